# Top-level tests of scv_demod

TB_TOP   := scv_tb_top
TB_DIR   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
THIS     := $(TB_DIR)/Makefile
include $(TB_DIR)/../common.mk

DUT         := rtl
TOP_BUILD   := $(BUILD_ROOT)/top
# PROBE=1 adds the internal event log of scv_tb_probe (probe.txt in every run
# folder), in a build and run folders of its own
PROBE       ?=
OBJ_DIR     := $(TOP_BUILD)/obj_$(DUT)$(if $(PROBE),_probe)
SIM_BIN     := $(OBJ_DIR)/V$(TB_TOP)
SIM_TIMEOUT ?= 1200
GEN_TIMEOUT ?= 300
MODEL_ENV   := PYTHONPATH=$(ROOT)/dv/model

# LENGTH=long runs every case at the length whose figure the README reports,
# with every check kept, in a folder of its own (see long-%)
LENGTH      ?= ci
export SCV_LENGTH := $(LENGTH)
RUNS        := $(TOP_BUILD)$(if $(filter long,$(LENGTH)),/long)$(if $(PROBE),/probe)
RESULTS     := $(RUNS)/results_$(DUT)

TESTS := $(shell sed -e 's/\#.*//' $(TB_DIR)/tests.txt | awk 'NF {print $$1}')

TB_SOURCES := $(TB_DIR)/scv_tb_if.sv $(TB_DIR)/scv_tb_pkg.sv $(TB_DIR)/scv_tb_top.sv $(TB_DIR)/scv_tb_cov.sv \
              $(TB_DIR)/scv_tb_acq_log.sv
TB_INCLUDES := $(TB_DIR)/scv_tb_chan.svh $(TB_DIR)/scv_tb_sync.svh $(TB_DIR)/scv_tb_disable.svh
TB_PROBE    := $(if $(PROBE),$(TB_DIR)/scv_tb_probe.sv)

# Link-time optimization lets the model inline the Verilator runtime's
# assertion-control and random-value calls. A top-level test then takes about
# a quarter less CPU time, for about 40 s more build time once per run.
TOP_CFLAGS  := -CFLAGS -O2 -CFLAGS -flto=2 -LDFLAGS -O2 -LDFLAGS -flto=2

# Covergroups of scv_tb_cov; every run writes its own coverage.dat
TOP_COVER   := --coverage-user

DUT_SOURCES := -f rtl/scv_demod.f
DUT_DEPS    := $(wildcard $(ROOT)/rtl/*.f $(ROOT)/rtl/*/*.f $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/*/*.svh)

.PHONY: build test clean coverage-functional

# Profile-guided build. The model is first compiled with profiling and runs
# one short case, then compiled again with that profile. The second binary
# gives the same outputs, and a top-level test takes a fifth to a quarter less
# CPU time, for about 360 CPU seconds more build time once per run. The
# training run is not a test, so its verdict is ignored and a missing profile
# only costs speed.
PROFILE_CASE := profile_2k
PROFILE_DIR  := $(BUILD_ROOT)/top_profile$(if $(PROBE),_probe)
VERILATE_TOP  = cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) $(TOP_CFLAGS) $(TOP_COVER) --timescale 1ps/1ps \
                -Mdir $(OBJ_DIR) -CFLAGS -I$(ROOT)/sw -I$(TB_DIR) $(DUT_SOURCES) $(TB_SOURCES) $(TB_PROBE) $(TB_DIR)/fw.c

# Every compile of the top-level bench reads or writes a profile, which the
# object cache cannot key on, so it is bypassed
$(SIM_BIN): export OBJCACHE :=

# A failed build leaves no binary behind, so no test can run a stale one.
# The .f lists are relative to the repository root.
$(SIM_BIN): $(TB_SOURCES) $(TB_PROBE) $(TB_INCLUDES) $(TB_DIR)/fw.c $(ROOT)/sw/scv_regs.h $(DUT_DEPS) $(THIS) \
            $(TB_DIR)/../common.mk
	@mkdir -p $(OBJ_DIR)
	@rm -rf $@ $(OBJ_DIR)/*.gcda $(PROFILE_DIR)
	$(VERILATE_TOP) -o $(notdir $@)_profile -CFLAGS -fprofile-generate -CFLAGS -fprofile-update=single \
	  -LDFLAGS -fprofile-generate
	cd $(ROOT) && $(MODEL_ENV) timeout $(GEN_TIMEOUT) $(PYTHON) -m scv_model.gen --case $(PROFILE_CASE) \
	  --out $(PROFILE_DIR) > /dev/null
	-timeout $(SIM_TIMEOUT) $@_profile +test=$(PROFILE_CASE) +case_dir=$(PROFILE_DIR) +seed=1 \
	  +verilator+rand+reset+2 +verilator+seed+1 +verilator+coverage+file+$(PROFILE_DIR)/coverage.dat \
	  > $(PROFILE_DIR)/sim.log 2>&1
	$(VERILATE_TOP) -CFLAGS -fprofile-use -CFLAGS -fprofile-partial-training -CFLAGS -Wno-missing-profile \
	  -CFLAGS -Wno-error=coverage-mismatch \
	  -LDFLAGS -fprofile-use -LDFLAGS -fprofile-partial-training

build: $(SIM_BIN)

test:
	@rm -rf $(RESULTS)
	@mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory -f $(THIS) build > $(TOP_BUILD)/build_$(DUT)$(if $(PROBE),_probe).log 2>&1 \
	  || echo "testbench build failed, see $(TOP_BUILD)/build_$(DUT)$(if $(PROBE),_probe).log"
	@$(MAKE) --no-print-directory -f $(THIS) -k $(addprefix result-,$(TESTS)) || true
	@status=0; \
	for name in $(TESTS); do \
	  if [ -f $(RESULTS)/$$name ]; then cat $(RESULTS)/$$name; \
	  else echo "$$name FAIL - no result"; status=1; fi; \
	  grep -q ' PASS ' $(RESULTS)/$$name 2>/dev/null || status=1; \
	done; exit $$status

test-%:
	@mkdir -p $(TOP_BUILD)
	@$(MAKE) --no-print-directory -f $(THIS) build > $(TOP_BUILD)/build_$(DUT)$(if $(PROBE),_probe).log 2>&1 \
	  || echo "testbench build failed, see $(TOP_BUILD)/build_$(DUT)$(if $(PROBE),_probe).log"
	@$(MAKE) --no-print-directory -f $(THIS) result-$*
	@cat $(RESULTS)/$*
	@grep -q ' PASS ' $(RESULTS)/$*

# One test: generate, simulate, check. Every step that cannot run is a failure.
result-%:
	@name=$*; dir=$(RUNS)/$$name; reason=""; \
	flow=$$(sed -e 's/#.*//' $(TB_DIR)/tests.txt | awk -v n=$$name '$$1 == n {print $$2}'); \
	flow=$${flow:-model}; \
	reference=$$(sed -e 's/#.*//' $(TB_DIR)/tests.txt | awk -v n=$$name '$$1 == n && $$2 == "pair" {print $$3}'); \
	runs="$$name:$$dir$${reference:+ $$reference:$$dir/reference}"; \
	rm -rf $$dir; mkdir -p $$dir $(RESULTS); start=$$(date +%s.%N); \
	if [ ! -x $(SIM_BIN) ]; then reason="testbench did not build"; fi; \
	if [ "$$flow" = pair ] && [ -z "$$reference" ]; then reason="pair flow without a reference case"; fi; \
	if [ -z "$$reason" ] && { [ "$$flow" = model ] || [ "$$flow" = pair ] || [ "$$flow" = stimulus ]; }; then \
	  for run in $$runs; do \
	    at=$${run#*:}; mkdir -p $$at; \
	    cd $(ROOT) && $(MODEL_ENV) timeout $(GEN_TIMEOUT) $(PYTHON) -m scv_model.gen --case $${run%%:*} \
	      --out $$at > $$at/gen.log 2>&1 || { reason="generator failed: $$(tail -n 1 $$at/gen.log)"; break; }; \
	  done; \
	fi; \
	if [ -z "$$reason" ]; then \
	  for run in $$runs; do \
	    at=$${run#*:}; \
	    timeout $(SIM_TIMEOUT) $(SIM_BIN) +test=$${run%%:*} +case_dir=$$at +seed=$(SIM_SEED) \
	      +verilator+coverage+file+$$at/coverage.dat $(SIM_ARGS_COMMON) > $$at/sim.log 2>&1; rc=$$?; \
	    if [ $$rc = 124 ]; then reason="simulation timed out after $(SIM_TIMEOUT) s"; break; \
	    elif [ $$rc != 0 ]; then \
	      detail=$$(grep -m 1 -E 'ERROR|Error|Assertion|FAILED' $$at/sim.log); \
	      reason="simulation: $${detail:-exit code $$rc}"; break; fi; \
	  done; \
	fi; \
	if [ -z "$$reason" ] && { [ "$$flow" = model ] || [ "$$flow" = pair ]; }; then \
	  cd $(ROOT) && $(MODEL_ENV) timeout $(GEN_TIMEOUT) $(PYTHON) -m scv_model.check --dir $$dir \
	    $${reference:+--reference $$dir/reference} \
	    > $$dir/check.log 2>&1 || reason="checker: $$(grep -m 1 -i fail $$dir/check.log)"; \
	fi; \
	if [ -z "$$reason" ] && [ "$$flow" != model ] && [ "$$flow" != bench ] && [ "$$flow" != pair ] && [ "$$flow" != stimulus ]; then \
	  reason="unknown flow '$$flow'"; fi; \
	wall=$$(awk -v a=$$start -v b=$$(date +%s.%N) 'BEGIN {print b - a}'); \
	rate=$$(grep -m 1 -o '[0-9]* cycles/s' $$dir/sim.log 2>/dev/null); \
	if [ -z "$$reason" ]; then verdict=PASS; else verdict=FAIL; fi; \
	printf '%-22s %s %7.1f s  %s  %s\n' $$name $$verdict $$wall "$${rate:-}" "$$reason" \
	  > $(RESULTS)/$$name

# Covergroup bins hit by the top-level runs left in the build folder. Each
# run writes its own coverage.dat, unless COVERAGE=1 collects every run's
# counts in one data folder, whose file name then wins on the command line.
coverage-functional:
	$(PYTHON) $(ROOT)/scripts/coverage_functional.py --runs $(TOP_BUILD) $(if $(COVERAGE),$(BUILD_ROOT)/data) \
	  --report $(TOP_BUILD)/coverage_functional.txt

clean:
	rm -rf $(TOP_BUILD)

include $(TB_DIR)/sync.mk

# Long run of a case, for the figure reported against its bound: the length
# switch of scv_model.cases picks the long symbol counts, a bad-input case is
# lengthened until twice the clean figure predicts 25 errors, and a case of
# several trials runs every one of them
LONG_TIMEOUT ?= 7200

long-%:
	@$(MAKE) --no-print-directory -f $(THIS) LENGTH=long TRIAL_ALL=1 SIM_TIMEOUT=$(LONG_TIMEOUT) \
	  GEN_TIMEOUT=$(LONG_TIMEOUT) test-$*

# Mixed-level run of one top-level case: the flat netlists of GL_TOP_UNITS
# from the flow's synthesis step take the place of their RTL, and every other
# unit stays in RTL. The build skips the profile and link-time optimization,
# because the netlists make the C++ several times larger.
include $(TB_DIR)/../gl/gl.mk
GL_TOP_UNITS ?= regs ctrl front demap deint
GL_TOP_CASE  ?= awgn_2k_g32_64qam
GL_TOP_DIR   := $(TOP_BUILD)/obj_gl
GL_TOP_RUNS  := $(TOP_BUILD)/gl
GL_TIMEOUT   ?= 3600
GL_NETLISTS   = $(foreach unit,$(GL_TOP_UNITS),$(call gl_netlist,$(unit)))
GL_RTL        = $(filter-out $(foreach unit,$(GL_TOP_UNITS),$(ROOT)/rtl/$(unit)/scv_$(unit).sv), \
                $(shell cd $(ROOT) && syn/expand_filelist.sh rtl/scv_demod.f))

.PHONY: gl-top gl-top-build

$(GL_TOP_DIR)/built: $(GL_NETLISTS) $(GL_CELLS) $(GL_MACROS) $(TB_SOURCES) $(TB_INCLUDES) $(TB_DIR)/fw.c \
                     $(ROOT)/sw/scv_regs.h $(DUT_DEPS) $(THIS) $(TB_DIR)/../common.mk
	@mkdir -p $(GL_TOP_DIR)
	@rm -f $@ $(GL_TOP_DIR)/V$(TB_TOP)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS_COMMON) $(TOP_COVER) -Wno-PINNOTFOUND --timescale 1ps/1ps \
	  -Mdir $(GL_TOP_DIR) -CFLAGS -I$(ROOT)/sw -I$(TB_DIR) $(GL_RTL) $(GL_CELLS) $(GL_MACROS) \
	  $(GL_NETLISTS) $(TB_SOURCES) $(TB_DIR)/fw.c
	@touch $@

gl-top-build:
	$(MAKE) --no-print-directory -C $(ROOT)/syn $(addprefix gl-netlist-,$(GL_TOP_UNITS))
	@mkdir -p $(GL_TOP_DIR)
	$(MAKE) --no-print-directory -f $(THIS) $(GL_TOP_DIR)/built > $(TOP_BUILD)/build_gl.log 2>&1 \
	  || { echo "gate-level testbench build failed, see $(TOP_BUILD)/build_gl.log"; exit 1; }

gl-top: gl-top-build
	@$(MAKE) --no-print-directory -f $(THIS) DUT=gl RUNS=$(GL_TOP_RUNS) SIM_TIMEOUT=$(GL_TIMEOUT) \
	  result-$(GL_TOP_CASE)
	@cat $(GL_TOP_RUNS)/results_gl/$(GL_TOP_CASE)
	@grep -q ' PASS ' $(GL_TOP_RUNS)/results_gl/$(GL_TOP_CASE)
