# Impulse refill unit test
TB_TOP := tb_refill
include ../../common.mk

export PYTHONDONTWRITEBYTECODE := 1

BUILD := $(BUILD_ROOT)/refill
SRCS  := $(PKG_FILES) $(WRAP_FILES) $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/refill/refill.f)) \
         $(HARNESS) tb_refill.sv
SEED  ?= 1

.PHONY: test test_mixed test_stall test_reset test_flush lint study clean

$(BUILD)/obj/V$(TB_TOP): $(SRCS)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) -Mdir $(BUILD)/obj $(SRCS)

test: test_mixed test_stall test_reset test_flush

# Mixed symbols at the chest's pace with light backpressure
test_mixed: $(BUILD)/obj/V$(TB_TOP)
	$(PYTHON) gen_refill.py --seed $(SEED) --out $(BUILD)/mixed
	$(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +stim=$(BUILD)/mixed +out=$(BUILD)/mixed.out \
	  +samples=$(BUILD)/mixed.got +ready_pct=80 +gap_pct=70
	$(PYTHON) check_refill.py $(BUILD)/mixed $(BUILD)/mixed.out $(BUILD)/mixed.got

# Back-to-back input and a sink that takes a third of the beats
test_stall: $(BUILD)/obj/V$(TB_TOP)
	$(PYTHON) gen_refill.py --seed $$(($(SEED) + 1)) --out $(BUILD)/stall
	$(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +stim=$(BUILD)/stall +out=$(BUILD)/stall.out \
	  +samples=$(BUILD)/stall.got +ready_pct=33 +gap_pct=0
	$(PYTHON) check_refill.py $(BUILD)/stall $(BUILD)/stall.out $(BUILD)/stall.got

# Reset in mid-traffic, records of the later symbols sent again
test_reset: $(BUILD)/obj/V$(TB_TOP)
	$(PYTHON) gen_refill.py --seed $(SEED) --out $(BUILD)/reset
	$(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +stim=$(BUILD)/reset +out=$(BUILD)/reset.out \
	  +samples=$(BUILD)/reset.got +ready_pct=80 +gap_pct=70 +reset_at=150000
	$(PYTHON) check_refill.py $(BUILD)/reset $(BUILD)/reset.out $(BUILD)/reset.got

# Queue emptied at a re-synchronization, the later lists sent again
test_flush: $(BUILD)/obj/V$(TB_TOP)
	$(PYTHON) gen_refill.py --seed $$(($(SEED) + 2)) --flush-at 109 --out $(BUILD)/flush
	$(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +stim=$(BUILD)/flush +out=$(BUILD)/flush.out \
	  +samples=$(BUILD)/flush.got +ready_pct=80 +gap_pct=70
	$(PYTHON) check_refill.py $(BUILD)/flush $(BUILD)/flush.out $(BUILD)/flush.got

# One pass against two on the use case 3 impulse case (several minutes, outside CI)
study:
	$(PYTHON) study_passes.py --seeds 40

LINT_SRCS := $(PKG_FILES) $(WRAP_FILES) $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/refill/refill.f))

lint:
	$(VERILATOR) --lint-only -Wall lint.vlt --top-module scv_refill $(LINT_SRCS)
	$(VERILATOR) --lint-only -Wall lint.vlt +define+SCV_SMALL --top-module scv_refill $(LINT_SRCS)
	slang --top scv_refill $(LINT_SRCS)
	slang -DSCV_SMALL --top scv_refill $(LINT_SRCS)

clean:
	rm -rf $(BUILD)
