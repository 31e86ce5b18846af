# Guard correlator unit test against generated OFDM signals
TB_TOP := tb_presync
include ../../common.mk

BUILD := $(BUILD_ROOT)/presync
SEED  ?= 5
SRCS  := $(PKG_FILES) $(WRAP_FILES) $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/presync/presync.f)) \
         $(ROOT)/dv/unit/common/scv_tb_harness.sv $(CURDIR)/tb_presync.sv

.PHONY: test clean

$(BUILD)/obj/V$(TB_TOP): $(SRCS)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) -Mdir $(BUILD)/obj $(SRCS)

$(BUILD)/cases_$(SEED)/cases.txt: gen_presync.py
	$(PYTHON) gen_presync.py --seed $(SEED) --out $(BUILD)/cases_$(SEED)

$(BUILD)/plateau_$(SEED)/cases.txt: gen_plateau.py gen_presync.py
	$(PYTHON) gen_plateau.py --seed $(SEED) --out $(BUILD)/plateau_$(SEED)

test: $(BUILD)/obj/V$(TB_TOP) $(BUILD)/cases_$(SEED)/cases.txt $(BUILD)/plateau_$(SEED)/cases.txt
	$(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +seed=$(SEED) +cases=$(BUILD)/cases_$(SEED)/cases.txt
	$(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +seed=$(SEED) +cases=$(BUILD)/plateau_$(SEED)/cases.txt

clean:
	rm -rf $(BUILD)

# One antenna dead: signal on one branch, its AGC's noise alone on the other.
# The blind cases run on their own (test-dead-blind).
.PHONY: test-dead test-dead-blind
test: test-dead

$(BUILD)/dead_$(SEED)/cases.txt: gen_dead_branch.py gen_presync.py
	$(PYTHON) gen_dead_branch.py --seed $(SEED) --out $(BUILD)/dead_$(SEED)

$(BUILD)/dead_blind_$(SEED)/cases.txt: gen_dead_branch.py gen_presync.py
	$(PYTHON) gen_dead_branch.py --seed $(SEED) --blind --out $(BUILD)/dead_blind_$(SEED)

test-dead: $(BUILD)/obj/V$(TB_TOP) $(BUILD)/dead_$(SEED)/cases.txt
	$(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +seed=$(SEED) +cases=$(BUILD)/dead_$(SEED)/cases.txt

test-dead-blind: $(BUILD)/obj/V$(TB_TOP) $(BUILD)/dead_blind_$(SEED)/cases.txt
	$(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +seed=$(SEED) +cases=$(BUILD)/dead_blind_$(SEED)/cases.txt

# One live branch fading for a moment during the first guard peak
.PHONY: test-fade

$(BUILD)/fade_$(SEED)/cases.txt: gen_fade.py gen_presync.py
	$(PYTHON) gen_fade.py --seed $(SEED) --out $(BUILD)/fade_$(SEED)

test-fade: $(BUILD)/obj/V$(TB_TOP) $(BUILD)/fade_$(SEED)/cases.txt
	$(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +seed=$(SEED) +cases=$(BUILD)/fade_$(SEED)/cases.txt
