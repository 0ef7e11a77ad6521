# Layout of one unit on ASAP7. UNIT, UNIT_TOP and UNIT_NETLIST come from the make call.
export PLATFORM    = asap7
export DESIGN_NAME = $(UNIT_TOP)
export DESIGN_NICKNAME = $(UNIT)

export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export VERILOG_FILES       = $(UNIT_NETLIST)
export SDC_FILE            = $(REPO)/syn/unit.sdc

# RAM MACROS
UNIT_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_64x21
export ADDITIONAL_LEFS  = $(foreach m,$(UNIT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(UNIT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# The register block has by far the most pins, so pins take every track of the edge
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks

# The register block's 20,386 pins, the IR table's 6,144 outputs among them, need an edge of
# at least 979 um, so its core is laid out at a lower utilization
ifeq ($(UNIT),regs)
export CORE_UTILIZATION = 28
endif

# Hold is repaired with a small margin, because the fast corner is timed after extraction
export HOLD_SLACK_MARGIN ?= 10

# The front end and the temporal denoiser missed hold by up to 5.5 ps after routing with 10 ps
ifneq ($(filter $(UNIT),fe tnr),)
export HOLD_SLACK_MARGIN = 20
endif

# The front end missed setup at WC by 10.6 ps on the LSC fetch address, from the cell size at its
# port to fetch_even_base, after hold buffers landed on that path. Setup is repaired with a margin there.
ifeq ($(UNIT),fe)
export SETUP_SLACK_MARGIN = 20
endif

# HOOKS
export PRE_CTS_TCL          = $(REPO)/syn/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(REPO)/syn/final_checks.tcl
