# scv_chest unit test
include ../../common.mk

TB_TOP    = tb_chest
BUILD     = $(BUILD_ROOT)/chest
DATA      = $(BUILD)/data
RTL_FILES = $(PKG_FILES) $(WRAP_FILES) $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/chest/chest.f))
HARNESS   = $(ROOT)/dv/unit/common/scv_tb_harness.sv
TB_FILES  = $(HARNESS) $(CURDIR)/tb_chest.sv
LINT_CFG  = $(ROOT)/dv/unit/postsync/lint.vlt

.PHONY: test fi lint clean

SCENARIOS = echo preecho long jumped

test: $(BUILD)/obj/V$(TB_TOP) $(BUILD)/obj_small/V$(TB_TOP) $(BUILD)/obj_cir/Vtb_ch_cir \
      $(BUILD)/obj_window/Vtb_ctrl_window $(foreach s,$(SCENARIOS) small,$(DATA)_$(s)/cells_in.txt)
	$(BUILD)/obj_window/Vtb_ctrl_window $(SIM_ARGS_COMMON)
	$(BUILD)/obj_cir/Vtb_ch_cir $(SIM_ARGS_COMMON) +done_delay=20
	$(BUILD)/obj_cir/Vtb_ch_cir $(SIM_ARGS_COMMON) +done_delay=21 +edge_shift=300
	set -e; for s in $(SCENARIOS); do \
	  echo "chest scenario $$s"; \
	  $(BUILD)/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +data=$(DATA)_$$s; \
	done; \
	echo "chest scenario small"; \
	$(BUILD)/obj_small/V$(TB_TOP) $(SIM_ARGS_COMMON) +data=$(DATA)_small +aux_latency=1

# Frequency-interpolator bias of every set in both modes: two 0 dB paths at
# the edges of the set's span, and one path alone at each edge
FI_MODES = 2k 8k
FI_SETS  = 0 1 2 3
FI_CASES = both early late

fi: $(BUILD)/obj_fi/Vtb_ch_fi
	@status=0; for m in $(FI_MODES); do for s in $(FI_SETS); do for c in $(FI_CASES); do \
	  dir=$(BUILD)/fi/$${m}_$${s}_$${c}; \
	  $(PYTHON) fi_bias.py gen --mode $$m --set $$s --case $$c --out $$dir || exit 1; \
	  $(BUILD)/obj_fi/Vtb_ch_fi $(SIM_ARGS_COMMON) +data=$$dir > $$dir/sim.log 2>&1 \
	    || { cat $$dir/sim.log; exit 1; }; \
	  $(PYTHON) fi_bias.py check --mode $$m --set $$s --case $$c --dir $$dir || status=1; \
	done; done; done; \
	if [ $$status -ne 0 ]; then echo "chest fi: FAIL"; else echo "chest fi: PASS"; fi; exit $$status

$(BUILD)/obj_fi/Vtb_ch_fi: $(RTL_FILES) $(HARNESS) $(CURDIR)/tb_ch_fi.sv
	mkdir -p $(BUILD)
	$(VERILATOR) $(filter-out --top-module $(TB_TOP),$(VFLAGS_COMMON)) --top-module tb_ch_fi \
	  -Mdir $(BUILD)/obj_fi $(RTL_FILES) $(HARNESS) $(CURDIR)/tb_ch_fi.sv

$(DATA)_%/cells_in.txt: gen_chest.py ../postsync/ofdm_model.py $(ROOT)/dv/model/scv_model/fi_tables.py
	$(PYTHON) gen_chest.py --out $(DATA)_$* --seed $(SIM_SEED) --scenario $*

$(BUILD)/obj/V$(TB_TOP): $(RTL_FILES) $(TB_FILES)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) -Mdir $(BUILD)/obj $(RTL_FILES) $(TB_FILES)

$(BUILD)/obj_cir/Vtb_ch_cir: $(RTL_FILES) $(HARNESS) $(CURDIR)/tb_ch_cir.sv
	mkdir -p $(BUILD)
	$(VERILATOR) $(filter-out --top-module $(TB_TOP),$(VFLAGS_COMMON)) --top-module tb_ch_cir \
	  -Mdir $(BUILD)/obj_cir $(RTL_FILES) $(HARNESS) $(CURDIR)/tb_ch_cir.sv

WINDOW_FILES = $(PKG_FILES) $(ROOT)/rtl/ctrl/scv_ctrl_window.sv $(HARNESS) $(CURDIR)/tb_ctrl_window.sv

$(BUILD)/obj_window/Vtb_ctrl_window: $(WINDOW_FILES)
	mkdir -p $(BUILD)
	$(VERILATOR) $(filter-out --top-module $(TB_TOP),$(VFLAGS_COMMON)) --top-module tb_ctrl_window \
	  -Mdir $(BUILD)/obj_window $(WINDOW_FILES)

$(BUILD)/obj_small/V$(TB_TOP): $(RTL_FILES) $(TB_FILES)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) +define+SCV_SMALL -Mdir $(BUILD)/obj_small $(RTL_FILES) $(TB_FILES)

lint:
	cd $(ROOT) && $(VERILATOR) --lint-only -Wall $(LINT_CFG) $(PKG_FILES) $(WRAP_FILES) -f rtl/chest/chest.f --top-module scv_chest
	cd $(ROOT) && $(VERILATOR) --lint-only -Wall $(LINT_CFG) +define+SCV_SMALL $(PKG_FILES) $(WRAP_FILES) -f rtl/chest/chest.f --top-module scv_chest
	cd $(ROOT) && slang -q $(PKG_FILES) $(WRAP_FILES) -f rtl/chest/chest.f --top scv_chest
	cd $(ROOT) && slang -q -DSCV_SMALL $(PKG_FILES) $(WRAP_FILES) -f rtl/chest/chest.f --top scv_chest

clean:
	rm -rf $(BUILD)
