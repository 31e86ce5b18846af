# Demapper unit test
TB_TOP := tb_demap
include ../../common.mk

# Keep the source folders free of byte code
export PYTHONDONTWRITEBYTECODE := 1

BUILD := $(BUILD_ROOT)/demap
SRCS  := $(PKG_FILES) $(WRAP_FILES) $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/demap/demap.f)) \
         $(ROOT)/dv/unit/common/scv_tb_harness.sv tb_demap.sv
SEED  ?= 11

.PHONY: test lint clean

$(BUILD)/obj/V$(TB_TOP): $(SRCS)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) -Mdir $(BUILD)/obj $(SRCS)

test: $(BUILD)/obj/V$(TB_TOP)
	$(PYTHON) gen_demap.py --seed $(SEED) --out $(BUILD)/stim.txt
	$(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +stim=$(BUILD)/stim.txt +cells=$(BUILD)/cells.txt \
	  +mer=$(BUILD)/mer.txt
	$(PYTHON) check_demap.py $(BUILD)/stim.txt $(BUILD)/cells.txt $(BUILD)/mer.txt
	$(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +stim=$(BUILD)/stim.txt +cells=$(BUILD)/cells.txt \
	  +mer=$(BUILD)/mer.txt +reset_at=2500
	$(PYTHON) check_demap.py $(BUILD)/stim.txt $(BUILD)/cells.txt $(BUILD)/mer.txt

LINT_SRCS := $(PKG_FILES) $(WRAP_FILES) $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/demap/demap.f))

lint:
	$(VERILATOR) --lint-only -Wall lint.vlt --top-module scv_demap $(LINT_SRCS)
	$(VERILATOR) --lint-only -Wall lint.vlt +define+SCV_SMALL --top-module scv_demap $(LINT_SRCS)
	slang --top scv_demap $(LINT_SRCS)
	slang -DSCV_SMALL --top scv_demap $(LINT_SRCS)

clean:
	rm -rf $(BUILD)
