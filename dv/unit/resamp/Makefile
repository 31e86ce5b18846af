# scv_resamp unit tests, and the r2c to resamp chain as the top connects it
TB_TOP := tb_resamp
include ../../common.mk

BUILD  := $(BUILD_ROOT)/resamp
SRCS   := $(PKG_FILES) $(WRAP_FILES) $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/resamp/resamp.f)) \
          $(ROOT)/dv/unit/common/scv_tb_harness.sv
CHAIN  := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/r2c/r2c.f))
TESTS  ?=

.PHONY: test clean

test: $(BUILD)/obj/V$(TB_TOP) $(BUILD)/chain/Vtb_chain
	$(PYTHON) test_resamp.py --binary $(BUILD)/obj/V$(TB_TOP) --chain-binary $(BUILD)/chain/Vtb_chain \
	  --build $(BUILD) --sim-args "$(SIM_ARGS_COMMON)" $(TESTS)

$(BUILD)/obj/V$(TB_TOP): $(SRCS) $(CURDIR)/tb_resamp.sv
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) -Mdir $(BUILD)/obj $(ROOT)/rtl/lint/waivers.vlt $(SRCS) $(CURDIR)/tb_resamp.sv

$(BUILD)/chain/Vtb_chain: $(SRCS) $(CHAIN) $(CURDIR)/tb_chain.sv
	mkdir -p $(BUILD)
	$(VERILATOR) $(subst --top-module $(TB_TOP),--top-module tb_chain,$(VFLAGS_COMMON)) -Mdir $(BUILD)/chain \
	  $(ROOT)/rtl/lint/waivers.vlt $(SRCS) $(CHAIN) $(CURDIR)/tb_chain.sv

clean:
	rm -rf $(BUILD)
