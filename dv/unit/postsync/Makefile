# scv_postsync unit test
include ../../common.mk

TB_TOP    = tb_postsync
BUILD     = $(BUILD_ROOT)/postsync
DATA      = $(BUILD)/data
RTL_FILES = $(PKG_FILES) $(WRAP_FILES) $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/postsync/postsync.f))
TB_FILES  = $(ROOT)/dv/unit/common/scv_tb_harness.sv $(CURDIR)/tb_postsync.sv

.PHONY: test lint clean

SCENARIOS       = 2k 2k_resync 8k_slip 2k_rate 8k_rate 8k_edge
SMALL_SCENARIOS = 2k_small 8k_small

test: $(BUILD)/obj/V$(TB_TOP) $(BUILD)/obj_small/V$(TB_TOP) \
      $(foreach s,$(SCENARIOS) 2k_dead 2k_faded $(SMALL_SCENARIOS),$(DATA)_$(s)/stim.txt)
	set -e; for s in $(SCENARIOS); do \
	  echo "postsync scenario $$s"; \
	  $(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +data=$(DATA)_$$s; \
	done; \
	echo "postsync scenario 2k_dead"; \
	$(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +data=$(DATA)_2k_dead +noise_branch=1; \
	echo "postsync scenario 2k_faded"; \
	$(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +data=$(DATA)_2k_faded +faded; \
	for s in $(SMALL_SCENARIOS); do \
	  echo "postsync scenario $$s"; \
	  $(BUILD)/obj_small/V$(TB_TOP) $(SIM_ARGS_COMMON) +data=$(DATA)_$$s +warmup_cells=6 +buf_latency=1; \
	done

$(DATA)_%/stim.txt: gen_postsync.py ofdm_model.py
	$(PYTHON) gen_postsync.py --out $(DATA)_$* --seed $(SIM_SEED) --scenario $*

$(BUILD)/obj/V$(TB_TOP): $(RTL_FILES) $(TB_FILES)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) -Mdir $(BUILD)/obj $(RTL_FILES) $(TB_FILES)

$(BUILD)/obj_small/V$(TB_TOP): $(RTL_FILES) $(TB_FILES)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) +define+SCV_SMALL -Mdir $(BUILD)/obj_small $(RTL_FILES) $(TB_FILES)

lint:
	cd $(ROOT) && $(VERILATOR) --lint-only -Wall $(CURDIR)/lint.vlt $(PKG_FILES) $(WRAP_FILES) -f rtl/postsync/postsync.f --top-module scv_postsync
	cd $(ROOT) && $(VERILATOR) --lint-only -Wall $(CURDIR)/lint.vlt +define+SCV_SMALL $(PKG_FILES) $(WRAP_FILES) -f rtl/postsync/postsync.f --top-module scv_postsync
	cd $(ROOT) && slang -q $(PKG_FILES) $(WRAP_FILES) -f rtl/postsync/postsync.f --top scv_postsync
	cd $(ROOT) && slang -q -DSCV_SMALL $(PKG_FILES) $(WRAP_FILES) -f rtl/postsync/postsync.f --top scv_postsync

clean:
	rm -rf $(BUILD)
