# scv_fft unit tests: engine core against numpy.fft, then the whole unit
SHELL := /bin/bash
TB_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
include $(TB_DIR)/../../common.mk

BUILD     := $(BUILD_ROOT)/fft
FFT_FILES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/fft/fft.f))
RTL_FILES := $(PKG_FILES) $(WRAP_FILES) $(FFT_FILES)
HARNESS   := $(ROOT)/dv/unit/common/scv_tb_harness.sv
VECTORS   := $(TB_DIR)/fft_vectors.py
SCENARIOS := framer_2k cycles_8k switch_reset
VECTOR_SEED ?= 1

ENGINE_SIM := $(BUILD)/obj_engine/Vtb_fft_engine
SMALL_SIM  := $(BUILD)/obj_small/Vtb_fft_engine
UNIT_SIM   := $(BUILD)/obj_unit/Vtb_fft
BLANK_SIM  := $(BUILD)/obj_blank/Vtb_blank
CHAIN_FILES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/r2c/r2c.f $(ROOT)/rtl/resamp/resamp.f))

.PHONY: test engine engine_small $(SCENARIOS) blank lint clean

test: engine engine_small $(SCENARIOS) blank

$(BUILD):
	mkdir -p $@

# Stimulus and NumPy expectations
$(BUILD)/engine_cases.txt: $(VECTORS) | $(BUILD)
	$(PYTHON) $(VECTORS) engine $@ --seed $(VECTOR_SEED)

$(BUILD)/small_cases.txt: $(VECTORS) | $(BUILD)
	$(PYTHON) $(VECTORS) engine $@ --seed $(VECTOR_SEED) --max-log2 6

$(BUILD)/%_stim.txt: $(VECTORS) | $(BUILD)
	$(PYTHON) $(VECTORS) $* $(BUILD) --seed $(VECTOR_SEED)

# Simulators
$(ENGINE_SIM): TB_TOP = tb_fft_engine
$(ENGINE_SIM): $(RTL_FILES) $(HARNESS) $(TB_DIR)/fft_engine_harness.sv $(TB_DIR)/tb_fft_engine.sv | $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) -Mdir $(BUILD)/obj_engine $(RTL_FILES) $(HARNESS) \
	  $(TB_DIR)/fft_engine_harness.sv $(TB_DIR)/tb_fft_engine.sv > $(BUILD)/engine_build.log 2>&1 \
	  || (cat $(BUILD)/engine_build.log; exit 1)

$(SMALL_SIM): TB_TOP = tb_fft_engine
$(SMALL_SIM): $(RTL_FILES) $(HARNESS) $(TB_DIR)/fft_engine_harness.sv $(TB_DIR)/tb_fft_engine.sv | $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) +define+SCV_SMALL -Mdir $(BUILD)/obj_small $(RTL_FILES) $(HARNESS) \
	  $(TB_DIR)/fft_engine_harness.sv $(TB_DIR)/tb_fft_engine.sv > $(BUILD)/small_build.log 2>&1 \
	  || (cat $(BUILD)/small_build.log; exit 1)

$(UNIT_SIM): TB_TOP = tb_fft
$(UNIT_SIM): $(RTL_FILES) $(HARNESS) $(TB_DIR)/tb_fft_engine.sv $(TB_DIR)/tb_fft.sv | $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) -Mdir $(BUILD)/obj_unit $(RTL_FILES) $(HARNESS) \
	  $(TB_DIR)/tb_fft_engine.sv $(TB_DIR)/tb_fft.sv > $(BUILD)/unit_build.log 2>&1 \
	  || (cat $(BUILD)/unit_build.log; exit 1)

$(BLANK_SIM): TB_TOP = tb_blank
$(BLANK_SIM): $(RTL_FILES) $(CHAIN_FILES) $(HARNESS) $(TB_DIR)/tb_blank.sv | $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) -Mdir $(BUILD)/obj_blank $(ROOT)/rtl/lint/waivers.vlt $(RTL_FILES) \
	  $(sort $(CHAIN_FILES)) $(HARNESS) $(TB_DIR)/tb_blank.sv > $(BUILD)/blank_build.log 2>&1 \
	  || (cat $(BUILD)/blank_build.log; exit 1)

# Runs
engine: $(ENGINE_SIM) $(BUILD)/engine_cases.txt
	cd $(BUILD) && $(ENGINE_SIM) +cases=engine_cases.txt $(SIM_ARGS_COMMON) 2>&1 | tee engine.log; \
	  test $${PIPESTATUS[0]} -eq 0 && grep -q "tb_fft_engine: PASS" engine.log

engine_small: $(SMALL_SIM) $(BUILD)/small_cases.txt
	cd $(BUILD) && $(SMALL_SIM) +cases=small_cases.txt $(SIM_ARGS_COMMON) 2>&1 | tee engine_small.log; \
	  test $${PIPESTATUS[0]} -eq 0 && grep -q "tb_fft_engine: PASS" engine_small.log

$(SCENARIOS): %: $(UNIT_SIM) $(BUILD)/%_stim.txt
	cd $(BUILD) && $(UNIT_SIM) +scenario=$* $(SIM_ARGS_COMMON) 2>&1 | tee $*.log; \
	  test $${PIPESTATUS[0]} -eq 0 && grep -q "tb_fft $*: PASS" $*.log

# Blank records against the ADC flags, through r2c and the resampler
blank: $(BLANK_SIM)
	$(PYTHON) $(TB_DIR)/test_blank.py --binary $(BLANK_SIM) --build $(BUILD) --sim-args "$(SIM_ARGS_COMMON)"

# Lint of the unit in the shipped and the small build
lint:
	$(VERILATOR) --lint-only -Wall $(ROOT)/rtl/lint/waivers.vlt $(RTL_FILES) --top-module scv_fft
	$(VERILATOR) --lint-only -Wall +define+SCV_SMALL $(ROOT)/rtl/lint/waivers.vlt $(RTL_FILES) --top-module scv_fft
	slang --top scv_fft $(RTL_FILES)
	slang --top scv_fft -DSCV_SMALL $(RTL_FILES)

clean:
	rm -rf $(BUILD)
