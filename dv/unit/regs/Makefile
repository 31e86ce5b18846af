# scv_regs unit test
TB_TOP := tb_regs
include ../../common.mk

BUILD := $(BUILD_ROOT)/regs
SRCS  := $(PKG_FILES) $(WRAP_FILES) $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/regs/regs.f)) \
         $(HARNESS) $(CURDIR)/tb_regs.sv

.PHONY: test clean

test: $(BUILD)/V$(TB_TOP)
	$(BUILD)/V$(TB_TOP) $(SIM_ARGS_COMMON)

$(BUILD)/V$(TB_TOP): $(SRCS)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) --Mdir $(BUILD) $(ROOT)/rtl/lint/waivers.vlt $(CURDIR)/tb_regs.vlt $(SRCS)

clean:
	rm -rf $(BUILD)
