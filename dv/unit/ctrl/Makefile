# scv_ctrl unit test, one simulation per scenario
TB_TOP := tb_ctrl
include ../../common.mk

BUILD := $(BUILD_ROOT)/ctrl
SRCS  := $(PKG_FILES) $(WRAP_FILES) $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/ctrl/ctrl.f)) \
         $(ROOT)/dv/unit/common/scv_tb_harness.sv $(CURDIR)/tb_ctrl.sv
TESTS := acquisition search_timeout fft_timeout loss_relock starvation_gap tps_fifo resync \
         window_moves tuner_settle preload_fallback preload_gain \
         entry_rule steep_chain reset_values tuner_relock lock_one dead_branch quiet_lock \
         fill_after_quiet

.PHONY: test clean

test: $(BUILD)/V$(TB_TOP)
	@failed=""; \
	for t in $(TESTS); do \
	  $(BUILD)/V$(TB_TOP) $(SIM_ARGS_COMMON) +test=$$t > $(BUILD)/$$t.log 2>&1 || failed="$$failed $$t"; \
	  grep -E '^(test:|FAIL|ctrl:)' $(BUILD)/$$t.log; \
	done; \
	if [ -n "$$failed" ]; then echo "ctrl tests failed:$$failed"; exit 1; fi

$(BUILD)/V$(TB_TOP): $(SRCS)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) --Mdir $(BUILD) $(ROOT)/rtl/lint/waivers.vlt $(SRCS)

clean:
	rm -rf $(BUILD)
