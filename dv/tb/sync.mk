# Timed cases of scv_model.cases_sync, judged by scv_model.acq

# ROOT in common.mk is taken from the last makefile read, which is this one
ROOT       := $(abspath $(TB_DIR)/../..)
# On two cores or fewer the runner already fills every core with tests, so a
# case runs its trials one at a time
TRIAL_JOBS ?= $(if $(filter 1 2,$(shell nproc)),1,2)
# TRIAL_ALL=1 runs every trial of a case, also once the trials run have decided it
TRIAL_ALL  ?= 0
# Cases whose README figure needs every trial
FULL_CASES := sync_blind_2k sync_blind_2k_set2 sync_blind_2k_set3 sync_blind_2k_set4 sync_blind_2k_cfg8k \
              sync_blind_2k_etsi_set1 sync_blind_2k_etsi_set2 sync_blind_2k_etsi_set3 \
              sync_dead_b1_2k_g32 sync_dead_b0_2k_g32

define timed_result
	@name=$(@:result-%=%); dir=$(RUNS)/$$name; mkdir -p $(RESULTS); rm -rf $$dir; \
	start=$$(date +%s.%N); \
	if [ ! -x $(SIM_BIN) ]; then \
	  echo "testbench did not build" > $(RUNS)/$$name.log; rc=1; \
	else \
	  cd $(ROOT) && $(MODEL_ENV) $(PYTHON) -m scv_model.acq --case $$name --sim $(SIM_BIN) --out $$dir \
	    --jobs $(TRIAL_JOBS) --timeout $(SIM_TIMEOUT) --sim-args "$(SIM_ARGS_COMMON)" \
	    $(if $(filter 1,$(TRIAL_ALL)),--all) \
	    > $(RUNS)/$$name.log 2>&1; rc=$$?; \
	fi; \
	wall=$$(awk -v a=$$start -v b=$$(date +%s.%N) 'BEGIN {print b - a}'); \
	if [ $$rc = 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
	printf '%-22s %s %7.1f s  %s\n' $$name $$verdict $$wall "$$(tail -n 1 $(RUNS)/$$name.log)" \
	  > $(RESULTS)/$$name; \
	sed -e '$$d' -e 's/^/  /' $(RUNS)/$$name.log >> $(RESULTS)/$$name
endef

result-sync_%:
	$(timed_result)

result-bad_%:
	$(timed_result)

# Every trial run and printed at the long length, for the README figures
.PHONY: full
full:
	@status=0; for name in $(FULL_CASES); do \
	  $(MAKE) --no-print-directory -f $(THIS) long-$$name || status=1; \
	done; exit $$status

full-%:
	@$(MAKE) --no-print-directory -f $(THIS) long-$*
