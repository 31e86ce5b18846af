# Suceava-OFDM build and test entry points
SHELL     := /bin/bash
ROOT      := $(abspath .)
BUILD     := $(ROOT)/build
PYTHON    ?= python3
export TMPDIR := /tmp

SHIPPED_F := rtl/scv_demod.f
SMALL_F   := rtl/scv_demod_small.f
UNITS     := front r2c resamp presync fft postsync chest eq demap deint ctrl regs

.PHONY: all lint lint-verilator lint-slang test test-seeds test-units test-top test-model elab coverage formal mutants synth pnr gl gl-top clean

all: lint test elab

# Lint: Verilator -Wall and slang on the shipped and the small build, and
# Verilator on the macro mapping of the RAM wrappers with their models
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall rtl/lint/waivers.vlt -f $(SHIPPED_F) --top-module scv_demod
	verilator --lint-only -Wall rtl/lint/waivers.vlt -f $(SMALL_F) --top-module scv_demod
	verilator --lint-only -Wall rtl/lint/waivers.vlt +define+SCV_ASAP7 -f $(SHIPPED_F) \
	  rtl/wrap/scv_fakeram_model.sv rtl/wrap/scv_regfile_model.sv --top-module scv_demod

lint-slang:
	slang --quiet -Werror --top scv_demod -f $(SHIPPED_F)
	slang --quiet -Werror --top scv_demod -f $(SMALL_F)

# Self-checking unit and top-level tests, known issues excepted
test:
	$(PYTHON) scripts/run_tests.py --list dv/tests.txt --other dv/tests_seeds.txt --known README.rst

# Further seeds, trial sets and modes of cases that CI runs once
test-seeds:
	$(PYTHON) scripts/run_tests.py --list dv/tests_seeds.txt --other dv/tests.txt --known README.rst

# Yosys elaboration: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# Line and branch coverage of the RTL per unit over every test of dv/tests.txt
# and the functional covergroups of the top-level runs
coverage:
	@status=0; \
	$(PYTHON) scripts/coverage.py || status=1; \
	$(MAKE) --no-print-directory -f dv/tb/Makefile coverage-functional COVERAGE=1 || status=1; \
	exit $$status

formal:
	$(MAKE) -C formal formal

mutants:
	$(PYTHON) scripts/mutants.py run --table dv/mutants.tsv --known README.rst

# Synthesis and timing before placement: the whole block, one unit (make
# synth-scv_regs) or a unit laid out in blocks (make synth-scv_refill_rest)
synth:
	$(MAKE) -C syn synth

synth-%:
	$(MAKE) -C syn synth-$*

pnr:
	$(MAKE) -C syn pnr

# Gate-level checks: each of the five synthesized units in its own testbench
# and the reset check, then one top-level case with those netlists in the block
gl:
	$(MAKE) -C syn gl

gl-top:
	$(MAKE) -f dv/tb/Makefile gl-top

clean:
	rm -rf $(BUILD)
