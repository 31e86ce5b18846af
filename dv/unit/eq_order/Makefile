# Chest and eq order assertions under random stimulus (small build)
TB_TOP := tb_eq_order
include ../../common.mk

BUILD := $(BUILD_ROOT)/eq_order
FORMAL := $(ROOT)/formal
SRCS  := $(PKG_FILES) $(WRAP_FILES) \
         $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/chest/chest.f $(ROOT)/rtl/eq/eq.f)) \
         $(FORMAL)/scv_eq_order_watch.sv $(FORMAL)/scv_eq_order_sva.sv $(CURDIR)/tb_eq_order.sv
TESTS := random restart

.PHONY: test clean

test: $(BUILD)/V$(TB_TOP)
	@failed=""; \
	for t in $(TESTS); do \
	  $(BUILD)/V$(TB_TOP) $(SIM_ARGS_COMMON) +test=$$t +seed=$(SIM_SEED) > $(BUILD)/$$t.log 2>&1 \
	    || failed="$$failed $$t"; \
	  grep -E '^(test:|eq_order:|%Error|%Fatal)' $(BUILD)/$$t.log | head -5; \
	done; \
	if [ -n "$$failed" ]; then echo "eq_order tests failed:$$failed"; exit 1; fi

$(BUILD)/V$(TB_TOP): $(SRCS)
	$(VERILATOR) $(VFLAGS_COMMON) +define+SCV_SMALL --Mdir $(BUILD) $(ROOT)/rtl/lint/waivers.vlt $(SRCS)

clean:
	rm -rf $(BUILD)

# Faults applied to a copy of the RTL: each must trip an order assertion or the end check.
# The error limit keeps the run going past the units' own assertions, so the exit code
# says nothing here and the log decides.
FAULT_DIR := $(BUILD)/faults
FAULTS    := eq_header_lag chest_wrong_slot_tag chest_first_flag chest_repeat_last

fault_file_eq_header_lag        := rtl/eq/scv_eq.sv
fault_from_eq_header_lag        := pipe_cell.hdr = hdr_q\[LATENCY\];
fault_to_eq_header_lag          := pipe_cell.hdr = hdr_q[LATENCY-1];
fault_file_chest_wrong_slot_tag := rtl/chest/scv_chest.sv
fault_from_chest_wrong_slot_tag := out_tag <= slot_tag\[start_slot\];
fault_to_chest_wrong_slot_tag   := out_tag <= slot_tag[in_slot];
fault_file_chest_first_flag     := rtl/chest/scv_chest.sv
fault_from_chest_first_flag     := cell_out.hdr.first   = cell_pipe\[CELL_LAT-1\].first;
fault_to_chest_first_flag       := cell_out.hdr.first   = cell_pipe[CELL_LAT-1].last;
fault_file_chest_repeat_last    := rtl/chest/scv_chest.sv
fault_from_chest_repeat_last    := out_pop   = out_valid && out_ready;
fault_to_chest_repeat_last      := out_pop   = out_valid \&\& out_ready \&\& !out_cell.hdr.last;

.PHONY: faults $(addprefix fault-,$(FAULTS))

faults: $(addprefix fault-,$(FAULTS))

# The substitution must change the copy, or the fault run itself fails
$(addprefix fault-,$(FAULTS)): fault-%:
	rm -rf $(FAULT_DIR)/$*
	mkdir -p $(FAULT_DIR)/$*
	cp -r $(ROOT)/rtl $(FAULT_DIR)/$*/rtl
	sed -i 's/$(fault_from_$*)/$(fault_to_$*)/' $(FAULT_DIR)/$*/$(fault_file_$*)
	! cmp -s $(ROOT)/$(fault_file_$*) $(FAULT_DIR)/$*/$(fault_file_$*)
	$(VERILATOR) $(VFLAGS_COMMON) +define+SCV_SMALL --Mdir $(FAULT_DIR)/$*/obj $(ROOT)/rtl/lint/waivers.vlt \
	  $(subst $(ROOT)/rtl/,$(FAULT_DIR)/$*/rtl/,$(SRCS)) > $(FAULT_DIR)/$*/build.log 2>&1
	-$(FAULT_DIR)/$*/obj/V$(TB_TOP) $(SIM_ARGS_COMMON) +verilator+error+limit+1000 +test=random \
	  +seed=$(SIM_SEED) > $(FAULT_DIR)/$*/run.log 2>&1
	@grep -m1 -E 'scv_eq_order_sva.*failed|neither left whole' $(FAULT_DIR)/$*/run.log
	@echo "fault $*: caught"
