# Front unit tests: crossing FIFO and front datapath
include ../../common.mk

BUILD    := $(BUILD_ROOT)/front
SEED     ?= 3
RTL_SRCS := $(PKG_FILES) $(WRAP_FILES) \
            $(addprefix $(ROOT)/,$(filter-out rtl/wrap/scv_afifo.sv,$(shell cat $(ROOT)/rtl/front/front.f)))
VFLAGS    = $(filter-out --top-module $(TB_TOP),$(VFLAGS_COMMON))
# The harness follows each testbench so that it takes the testbench's timescale
HARNESS  := $(ROOT)/dv/unit/common/scv_tb_harness.sv

.PHONY: test test_afifo test_front study clean

test: test_afifo test_front

$(BUILD)/afifo/Vtb_afifo: $(RTL_SRCS) tb_afifo.sv $(HARNESS)
	mkdir -p $(BUILD)/afifo
	$(VERILATOR) $(VFLAGS) --top-module tb_afifo -Mdir $(BUILD)/afifo $(RTL_SRCS) $(CURDIR)/tb_afifo.sv $(HARNESS)

$(BUILD)/front/Vtb_front: $(RTL_SRCS) tb_front.sv $(HARNESS)
	mkdir -p $(BUILD)/front
	$(VERILATOR) $(VFLAGS) --top-module tb_front -Mdir $(BUILD)/front $(RTL_SRCS) $(CURDIR)/tb_front.sv $(HARNESS)

$(BUILD)/cases_$(SEED)/cases.txt: gen_front.py
	$(PYTHON) gen_front.py --seed $(SEED) --out $(BUILD)/cases_$(SEED)

test_afifo: $(BUILD)/afifo/Vtb_afifo
	$(BUILD)/afifo/Vtb_afifo $(SIM_ARGS_COMMON) +seed=$(SEED)

test_front: $(BUILD)/front/Vtb_front $(BUILD)/cases_$(SEED)/cases.txt
	mkdir -p $(BUILD)/logs
	$(BUILD)/front/Vtb_front $(SIM_ARGS_COMMON) +cases=$(BUILD)/cases_$(SEED)/cases.txt +outdir=$(BUILD)/logs
	$(PYTHON) check_front.py $(BUILD)/logs $(BUILD)/cases_$(SEED)

# Blanker run rule on the impulse cases' ADC words, outside the test
study:
	$(PYTHON) study_blank.py

clean:
	rm -rf $(BUILD)
