# Frequency-domain chain: fft, postsync, chest, eq, demap and deint together
SHELL  := /bin/bash
TB_TOP := tb_fd_chain
TB_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
include $(TB_DIR)/../../common.mk

export PYTHONDONTWRITEBYTECODE := 1

BUILD := $(BUILD_ROOT)/fd_chain
UNITS := fft postsync chest eq demap deint
RTL   := $(PKG_FILES) $(WRAP_FILES) \
         $(addprefix $(ROOT)/,$(shell cat $(foreach u,$(UNITS),$(ROOT)/rtl/$(u)/$(u).f)))
SIM   := $(BUILD)/obj/V$(TB_TOP)
CASES := qpsk_30 qpsk_20 qam16_30 qam16_20 qam64_30 qam64_20 stall_qam64_30 flush_qam16_30 race_qpsk_30 offset_qam64_30
SEED  ?= 3
JOBS  ?= 2

.PHONY: test runs clean $(addprefix run_,$(CASES))

test: $(SIM)
	$(MAKE) -j$(JOBS) --no-print-directory runs
	$(PYTHON) $(TB_DIR)/check_fd_chain.py $(addprefix $(BUILD)/,$(CASES))

runs: $(addprefix run_,$(CASES))

HARNESS := $(ROOT)/dv/unit/common/scv_tb_harness.sv

$(SIM): $(RTL) $(HARNESS) $(TB_DIR)/tb_fd_chain.sv
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) -Mdir $(BUILD)/obj $(RTL) $(HARNESS) $(TB_DIR)/tb_fd_chain.sv \
	  > $(BUILD)/build.log 2>&1 || (tail -40 $(BUILD)/build.log; exit 1)

# A failing simulation still leaves its files for the checker, which reports it
$(addprefix run_,$(CASES)): run_%: $(SIM)
	$(PYTHON) $(TB_DIR)/gen_fd_chain.py --case $* --seed $(SEED) --out $(BUILD)/$*
	-$(SIM) $(SIM_ARGS_COMMON) +case=$(BUILD)/$* > $(BUILD)/$*/sim.log 2>&1; \
	  echo "exit $$?" >> $(BUILD)/$*/sim.log; tail -3 $(BUILD)/$*/sim.log

clean:
	rm -rf $(BUILD)
