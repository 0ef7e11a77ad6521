MODEL_SRC_DIR := $(REPO)/dv/model
MODEL_TEST_DIR := $(REPO)/dv/unit/model
MODEL_BUILD := $(BUILD)/model
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(MODEL_SRC_DIR)
MODEL_VERILATOR ?= verilator

MODEL_SOURCES := $(wildcard $(MODEL_SRC_DIR)/*.cpp)
MODEL_OBJECTS := $(patsubst $(MODEL_SRC_DIR)/%.cpp,$(MODEL_BUILD)/obj/%.o,$(MODEL_SOURCES))
MODEL_HEADERS := $(wildcard $(MODEL_SRC_DIR)/*.h)

# Library for the harness
DA_MODEL_LIB := $(MODEL_BUILD)/libda_model.a
DA_MODEL_INC := $(MODEL_SRC_DIR)

$(MODEL_BUILD)/obj/%.o: $(MODEL_SRC_DIR)/%.cpp $(MODEL_HEADERS)
	@mkdir -p $(dir $@)
	$(CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(DA_MODEL_LIB): $(MODEL_OBJECTS)
	rm -f $@
	ar rcs $@ $^

# The line order of the stream source is checked here too.
MODEL_STREAM := $(REPO)/dv/tb/tb_stream.cpp

$(MODEL_BUILD)/model_selftest: $(MODEL_TEST_DIR)/model_selftest.cpp $(MODEL_STREAM) $(DA_MODEL_LIB) $(MODEL_HEADERS) \
  $(REPO)/dv/tb/tb_stream.h
	$(CXX) $(MODEL_CXXFLAGS) -I$(REPO)/dv/tb $< $(MODEL_STREAM) $(DA_MODEL_LIB) -o $@

$(MODEL_BUILD)/pkg_round_check: $(MODEL_TEST_DIR)/pkg_round_check.cpp $(DA_MODEL_LIB) $(MODEL_HEADERS)
	$(CXX) $(MODEL_CXXFLAGS) $< $(DA_MODEL_LIB) -o $@

# Rounding of the sample encoder and values of the decoder, run by the simulator.
# The testbench uses a few package items only, so unused package parameters are
# not reported.
MODEL_PKG_RTL := $(REPO)/rtl/common/da_pkg.sv $(REPO)/rtl/common/da_sample_table_pkg.sv \
  $(REPO)/rtl/common/da_sample_enc.sv $(REPO)/rtl/common/da_sample_dec.sv

$(MODEL_BUILD)/pkg/Vtb_pkg_round: $(MODEL_PKG_RTL) $(MODEL_TEST_DIR)/tb_pkg_round.sv
	@mkdir -p $(MODEL_BUILD)/pkg
	$(MODEL_VERILATOR) --binary --timing --timescale 1ns/1ps -Wall -Wno-UNUSEDPARAM --top-module tb_pkg_round \
	  --Mdir $(MODEL_BUILD)/pkg $^ -o Vtb_pkg_round

.PHONY: model_lib test_model test_model_pkg
model_lib: $(DA_MODEL_LIB)

test_model: $(MODEL_BUILD)/model_selftest
	@$(call unit_start,$@)
	$(MODEL_BUILD)/model_selftest
	@$(call unit_pass,$@)

# Channel of every site and PATTERN setting from the package's function
$(MODEL_BUILD)/channel/Vtb_pkg_channel: $(REPO)/rtl/common/da_pkg.sv $(MODEL_TEST_DIR)/tb_pkg_channel.sv
	@mkdir -p $(MODEL_BUILD)/channel
	$(MODEL_VERILATOR) --binary -Wall -Wno-UNUSEDPARAM --top-module tb_pkg_channel \
	  --Mdir $(MODEL_BUILD)/channel $^ -o Vtb_pkg_channel

test_model_pkg: $(MODEL_BUILD)/pkg_round_check $(MODEL_BUILD)/pkg/Vtb_pkg_round $(MODEL_BUILD)/channel/Vtb_pkg_channel
	@$(call unit_start,$@)
	$(MODEL_BUILD)/pkg_round_check vectors > $(MODEL_BUILD)/pkg/vectors.txt
	$(MODEL_BUILD)/pkg/Vtb_pkg_round +vectors=$(MODEL_BUILD)/pkg/vectors.txt \
	  > $(MODEL_BUILD)/pkg/package.txt
	$(MODEL_BUILD)/pkg_round_check check < $(MODEL_BUILD)/pkg/package.txt
	$(MODEL_BUILD)/channel/Vtb_pkg_channel > $(MODEL_BUILD)/channel/package.txt
	$(MODEL_BUILD)/pkg_round_check channels < $(MODEL_BUILD)/channel/package.txt
	@$(call unit_pass,$@)

UNIT_TESTS += test_model test_model_pkg

# Output error of the every-unit resilience scene under storage flips, from the
# model alone. Not part of the test suite.
MODEL_RESILIENCE_ARGS ?= --report
MODEL_CASES_SRC := $(REPO)/dv/tests/cases/da_cases.cpp $(REPO)/dv/tests/cases/da_resilience_case.cpp
MODEL_CASES_INC := -I$(REPO)/dv/tests/cases -I$(REPO)/dv/tb -I$(REPO)/sw

$(MODEL_BUILD)/model_resilience: $(MODEL_TEST_DIR)/model_resilience.cpp $(MODEL_CASES_SRC) $(DA_MODEL_LIB) \
  $(MODEL_HEADERS) $(REPO)/dv/tests/cases/da_cases.h $(REPO)/dv/tests/cases/da_resilience_case.h
	$(CXX) $(MODEL_CXXFLAGS) -pthread $(MODEL_CASES_INC) $< $(MODEL_CASES_SRC) $(DA_MODEL_LIB) -o $@

.PHONY: model-resilience model-resilience-rgbir
model-resilience: $(MODEL_BUILD)/model_resilience
	$(MODEL_BUILD)/model_resilience $(MODEL_RESILIENCE_ARGS)

# The same scene in both RGB-IR patterns with the IR plane written, seeds 1 to 10
model-resilience-rgbir: $(MODEL_BUILD)/model_resilience
	$(MODEL_BUILD)/model_resilience --rgbir-report --jobs 2
