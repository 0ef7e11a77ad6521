REF_DIR   := $(REPO)/dv/unit/ref
REF_BUILD := $(BUILD)/unit/ref
REF_BIN   := $(REF_BUILD)/Vtb_ref

REF_FILES := -f rtl/common/common.f -f rtl/ref/ref.f -f dv/ram/dv_ram.f dv/ram/dv_ram_pkg.sv \
  dv/checkers/da_ram_sp_checker.sv dv/checkers/da_fifo_checker.sv dv/checkers/da_skid_checker.sv dv/checkers/da_axi_read_checker.sv \
  dv/checkers/da_axi_write_checker.sv dv/checkers/da_ref_checker.sv dv/unit/ref/tb_ref.sv

REF_SOURCES := $(wildcard $(REPO)/rtl/common/*.sv $(REPO)/rtl/ref/*.sv $(REPO)/rtl/ref/*.f \
  $(REPO)/dv/ram/* $(REPO)/dv/checkers/*.sv) $(REF_DIR)/tb_ref.sv

# Runs: both width limits at 256-cycle latency with full read queues, read errors and broken
# words, rows that end in a short burst, disabled frames with columns at full rate, write
# errors, a slave that waits for W before AW, aborts, resets, random flips in the cache RAMs and
# planted flips in cache words (single, double at one read, and double whose second bit lands at
# the last read of its row), with the cache failures counted at each word's last read. The runs
# with an order mix frames of two cameras (A B A B, A A B A, random), each camera with its own
# buffers and stride, put write errors on chosen frames of camera A with and without frames of
# camera B between, and abort or reset with frames of both cameras in flight. The runs with scrub
# sweep the resting camera's buffer (A B A B sweeps nothing) with planted flips, scrub read and
# write errors, aborts during sweeps, a sweep that outlasts its frames, 25 % stalls on every
# channel, and the widest frame for the sweep rate.
REF_RUNS := +seed=1+width=256+height=16+frames=6+fullreads \
  +seed=2+width=64+height=16+frames=5+readerr=40+broken=3 \
  +seed=3+width=3840+height=16+frames=3+fullreads+readerr=5+broken=1 \
  +seed=4+width=112+height=18+frames=8+disable=250+colstall=40+beatgap=40 \
  +seed=9+width=512+height=16+frames=6+disable=400+colstall=0+beatgap=0 \
  +seed=5+width=208+height=16+frames=8+writeerr=6 \
  +seed=6+width=336+height=20+frames=5+wfirst+awstall=30+wstall=25 \
  +seed=7+width=256+height=16+frames=4+sessions=32+readerr=20+writeerr=4 \
  +seed=8+width=128+height=16+frames=3+sessions=8+reset \
  +seed=10+width=256+height=16+frames=6+flips=20+broken=2 \
  +seed=11+width=240+height=16+frames=5+plant=24+broken=2 \
  +seed=12+width=128+height=16+frames=8+order=AB \
  +seed=13+width=192+height=16+frames=9+order=AABA+readerr=20+broken=2 \
  +seed=14+width=128+height=16+frames=10+order=BABAA+errorframes=1.6 \
  +seed=15+width=128+height=16+frames=12+order=AAAB+errorframes=4.6 \
  +seed=16+width=128+height=16+frames=6+sessions=24+order=random+writeerr=10+readerr=10 \
  +seed=17+width=128+height=16+frames=6+sessions=6+reset+order=AB+disable=200 \
  +seed=18+width=192+height=18+frames=16+order=random+writeerr=8 \
  +seed=19+width=128+height=16+frames=8+order=AB+scrub \
  +seed=20+width=208+height=16+frames=12+order=AAAB+scrub+sweeps+scrubplant=40 \
  +seed=21+width=192+height=16+frames=12+order=AAAAAB+scrub+sweeps+scrubplant=30+broken=3 \
  +seed=22+width=128+height=16+frames=16+order=AAAB+scrub+sweeps+readerr=30+scruberr=15+scrubplant=60+wfirst \
  +seed=23+width=128+height=16+frames=8+sessions=24+order=AAABBB+scrub+sweeps+scrubplant=20+readerr=10+scruberr=100 \
  +seed=24+width=512+height=16+frames=8+order=AAAB+scrub+sweeps+disablecamera=0+latency=2000+scrubplant=30+restwait \
  +seed=25+width=240+height=18+frames=12+order=AAAB+scrub+sweeps+scrubplant=30+arstall=25+awstall=25+wstall=25+rgap=25+colstall=25+beatgap=25 \
  +seed=26+width=3840+height=8+frames=8+order=AAAB+scrub+sweeps+scrubplant=20

REF_VERILATOR = $(VERILATOR) --binary --timing --assert -Wno-fatal -j 2

$(REF_BIN): $(REF_SOURCES)
	@mkdir -p $(REF_BUILD)
	cd $(REPO) && $(REF_VERILATOR) --top-module tb_ref -Mdir $(REF_BUILD) -o Vtb_ref \
	  $(UNIT_OPT) -CFLAGS -I$(REPO)/dv/ram $(REF_FILES) dv/ram/dv_ram_dpi.cpp \
	  > $(REF_BUILD)/build.log 2>&1 || { tail -n 40 $(REF_BUILD)/build.log; exit 1; }

.PHONY: test_ref
test_ref: $(REF_BIN)
	@$(call unit_start,$@)
	@set -e; for run in $(REF_RUNS); do \
	  log=$(REF_BUILD)/run$$(echo $$run | tr '+=' '_-').log; \
	  $(REF_BIN) $$(echo $$run | sed 's/+/ +/g') $(call coverage_file,ref_$$(basename $$log .log)) > $$log 2>&1 || { tail -n 30 $$log; exit 1; }; \
	  grep "tb_ref:" $$log; \
	done
	@$(call unit_pass,$@)

UNIT_TESTS += test_ref

# Lint of the unit on its own, until the top level instantiates it.
.PHONY: test_ref_lint
test_ref_lint:
	@$(call unit_start,$@)
	cd $(REPO) && verilator --lint-only --quiet -Wall --top-module da_ref_dma -f dv/ram/dv_ram.f \
	  -f rtl/common/common.f -f rtl/ref/ref.f rtl/lint_waivers.vlt
	cd $(REPO) && $(SLANG) --top da_ref_dma -f dv/ram/dv_ram.f -f rtl/common/common.f -f rtl/ref/ref.f -q
	@echo "reference DMA lint clean"
	@$(call unit_pass,$@)

UNIT_TESTS += test_ref_lint
