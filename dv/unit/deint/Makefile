# Deinterleaver unit test
TB_TOP := tb_deint
include ../../common.mk

# Keep the source folders free of byte code
export PYTHONDONTWRITEBYTECODE := 1

BUILD := $(BUILD_ROOT)/deint
SRCS  := $(PKG_FILES) $(WRAP_FILES) $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/deint/deint.f)) \
         $(ROOT)/dv/unit/common/scv_tb_harness.sv tb_deint.sv
SEED  ?= 5

.PHONY: test test_unit test_chain lint clean

CHAIN_BUILD := $(BUILD)/chain
CHAIN_SRCS  := $(PKG_FILES) $(WRAP_FILES) \
               $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/eq/eq.f $(ROOT)/rtl/demap/demap.f $(ROOT)/rtl/deint/deint.f)) \
               tb_chain.sv

$(BUILD)/obj/V$(TB_TOP): $(SRCS)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) -Mdir $(BUILD)/obj $(SRCS)

test: test_unit test_chain

$(CHAIN_BUILD)/obj/Vtb_chain: $(CHAIN_SRCS)
	mkdir -p $(CHAIN_BUILD)
	$(VERILATOR) $(subst --top-module $(TB_TOP),--top-module tb_chain,$(VFLAGS_COMMON)) -Mdir $(CHAIN_BUILD)/obj $(CHAIN_SRCS)

test_chain: $(CHAIN_BUILD)/obj/Vtb_chain
	$(PYTHON) gen_chain.py --seed $(SEED) --prefix $(CHAIN_BUILD)/
	$(CHAIN_BUILD)/obj/Vtb_chain $(SIM_ARGS_COMMON) +prefix=$(CHAIN_BUILD)/
	$(PYTHON) check_chain.py $(CHAIN_BUILD)/

test_unit: $(BUILD)/obj/V$(TB_TOP)
	$(PYTHON) gen_deint.py --seed $(SEED) --prefix $(BUILD)/
	$(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +prefix=$(BUILD)/
	$(PYTHON) check_deint.py $(BUILD)/
	$(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +prefix=$(BUILD)/ +reset_at=4000
	$(PYTHON) check_deint.py $(BUILD)/

LINT_SRCS := $(PKG_FILES) $(WRAP_FILES) $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/deint/deint.f))

lint:
	$(VERILATOR) --lint-only -Wall lint.vlt --top-module scv_deint $(LINT_SRCS)
	$(VERILATOR) --lint-only -Wall lint.vlt +define+SCV_SMALL --top-module scv_deint $(LINT_SRCS)
	slang --top scv_deint $(LINT_SRCS)
	slang -DSCV_SMALL --top scv_deint $(LINT_SRCS)

clean:
	rm -rf $(BUILD)
