# scv_r2c unit tests, with the delay lines in the ASAP7 register-file model
TB_TOP := tb_r2c
include ../../common.mk

BUILD := $(BUILD_ROOT)/r2c
SRCS  := $(PKG_FILES) $(WRAP_FILES) $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/r2c/r2c.f)) $(CURDIR)/tb_r2c.sv
TESTS ?=

.PHONY: test clean

test: $(BUILD)/obj/V$(TB_TOP)
	$(PYTHON) test_r2c.py --binary $(BUILD)/obj/V$(TB_TOP) --build $(BUILD) \
	  --sim-args "$(SIM_ARGS_COMMON)" $(TESTS)

$(BUILD)/obj/V$(TB_TOP): $(SRCS)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) +define+SCV_ASAP7 -Mdir $(BUILD)/obj $(ROOT)/rtl/lint/waivers.vlt $(SRCS)

clean:
	rm -rf $(BUILD)
