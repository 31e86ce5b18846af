# scv_r2c unit tests, with the delay lines in the ASAP7 register-file model
TB_TOP := tb_r2c
include ../../common.mk

BUILD := $(BUILD_ROOT)/r2c
SRCS  := $(PKG_FILES) $(WRAP_FILES) $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/r2c/r2c.f)) \
         $(ROOT)/dv/unit/common/scv_tb_harness.sv $(CURDIR)/tb_r2c.sv
TESTS ?=

.PHONY: test clean

test: $(BUILD)/obj/V$(TB_TOP) $(BUILD)/ram/Vtb_ram_1r1w
	$(BUILD)/ram/Vtb_ram_1r1w $(SIM_ARGS_COMMON)
	$(PYTHON) test_r2c.py --binary $(BUILD)/obj/V$(TB_TOP) --build $(BUILD) \
	  --sim-args "$(SIM_ARGS_COMMON)" $(TESTS)

$(BUILD)/obj/V$(TB_TOP): $(SRCS)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) +define+SCV_ASAP7 -Mdir $(BUILD)/obj $(ROOT)/rtl/lint/waivers.vlt $(SRCS)

# The RAM wrapper alone, in every macro shape and as flops
$(BUILD)/ram/Vtb_ram_1r1w: $(PKG_FILES) $(WRAP_FILES) $(ROOT)/dv/unit/common/scv_tb_harness.sv $(CURDIR)/tb_ram_1r1w.sv
	mkdir -p $(BUILD)
	$(VERILATOR) $(subst --top-module $(TB_TOP),--top-module tb_ram_1r1w,$(VFLAGS_COMMON)) +define+SCV_ASAP7 \
	  -Mdir $(BUILD)/ram $(ROOT)/rtl/lint/waivers.vlt $^

clean:
	rm -rf $(BUILD)
