# Synthesis of the whole block and layout unit by unit through the OpenROAD flow
FLOW_HOME ?= /opt/orfs/flow
WORK_HOME ?= $(abspath ../build/syn)
PROJECT   := $(abspath ..)

# Units in order of size. The reduced build moves the FFT, chest and deint
# memories from macros into flops, so every unit is laid out at full size and
# pnr-small-<unit> is there only for trials.
FULL_UNITS  ?= scv_regs scv_ctrl scv_front scv_demap scv_resamp scv_eq scv_deint \
               scv_presync scv_fft scv_postsync scv_chest scv_r2c
SMALL_UNITS ?= $(FULL_UNITS)

ORFS = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
       DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(WORK_HOME)
CHECK = run RUN_SCRIPT=$(CURDIR)/layout_check.tcl RUN_LOG_NAME_STEM=layout_check

.PHONY: synth pnr pnr-table gl $(addprefix pnr-,$(FULL_UNITS)) $(addprefix pnr-small-,$(SMALL_UNITS)) \
        $(addprefix gl-,$(GL_UNITS))

SHELL       := /bin/bash
.SHELLFLAGS := -o pipefail -c

# One flow job at a time, because a layout takes several GB
.NOTPARALLEL:

# Whole design, or one unit with synth-<unit>, timed before placement. The
# hierarchy is kept so the statistics can be given per unit. The run fails on
# negative slack, on a missing slack line, on an unconstrained endpoint or
# port and on a writable flop array over 4,096 bits, after printing the table.
synth: synth-scv_demod

synth-%:
	$(ORFS) DESIGN_NAME=$* SYNTH_HIERARCHICAL=1 synth
	$(ORFS) DESIGN_NAME=$* SYNTH_HIERARCHICAL=1 run RUN_SCRIPT=$(CURDIR)/synth_timing.tcl \
	  RUN_LOG_NAME_STEM=synth_timing | tee $(WORK_HOME)/synth_timing_$*.txt
	python3 unit_table.py $(WORK_HOME)/reports/asap7/$*/base/synth_stat.txt $*
	@status=0; \
	python3 ram_limit.py $(WORK_HOME)/results/asap7/$*/base/mem.json || status=1; \
	slack=$$(sed -n 's/^worst setup slack at WC: \(-\?[0-9.]*\) ps$$/\1/p' \
	  $(WORK_HOME)/synth_timing_$*.txt); \
	if [ -z "$$slack" ]; then echo "$*: no slack line in the timing report"; status=1; \
	elif awk -v s=$$slack 'BEGIN {exit !(s < 0)}'; then \
	  echo "$*: setup slack $$slack ps, timing not met before placement"; status=1; \
	else echo "$*: setup slack $$slack ps, timing met before placement"; fi; \
	if ! grep -q '^constraint check: passed$$' $(WORK_HOME)/synth_timing_$*.txt; then \
	  echo "$*: unconstrained endpoints or ports, or no constraint check"; status=1; fi; \
	exit $$status

# Every unit through the full flow and its checks, then the table of all
pnr: $(addprefix pnr-,$(FULL_UNITS))
	python3 pnr_table.py $(WORK_HOME) $(FULL_UNITS)

pnr-table:
	python3 pnr_table.py $(WORK_HOME) $(FULL_UNITS)

$(addprefix pnr-,$(FULL_UNITS)): pnr-%:
	$(ORFS) DESIGN_NAME=$* finish
	$(ORFS) DESIGN_NAME=$* $(CHECK)

# Gate level: the unit testbench on the flat netlist that layout starts from,
# in Verilator, then the reset check from unknown flops in Icarus. The
# testbenches leave out their white-box probes under SCV_GATE_LEVEL. A unit
# whose makefile takes its design files in another variable names it in
# GL_VAR_<unit> and adds its own testbench and harness.
GL_UNITS ?= regs ctrl deint demap front
GL_TARGET_regs  = test
GL_TARGET_ctrl  = test
GL_TARGET_deint = test_unit
GL_TARGET_demap = test
GL_TARGET_front = test_front
GL_VAR_front    = RTL_SRCS
GL_PAYLOAD_demap = out_cell:out_valid
GL_PAYLOAD_front = out_sample:out_valid

# The PDK's sequential cells are replaced by dv/gl/scv_gl_cells.v, because
# its set/reset flop races in Verilator at zero delay.
GL_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS = $(wildcard $(addprefix $(GL_CELL_DIR)/*_,$(addsuffix _RVT_*.v,AO OA INVBUF SIMPLE))) \
           $(GL_CELL_DIR)/empty.v $(PROJECT)/dv/gl/scv_gl_cells.v
GL_SRCS  = $(PROJECT)/rtl/pkg/scv_pkg.sv $(PROJECT)/rtl/regs/scv_regs_pkg.sv \
           $(wildcard $(PROJECT)/rtl/wrap/*.sv) $(GL_CELLS) $(PROJECT)/dv/gl/scv_gl_macros.v
GL_NETLIST = $(WORK_HOME)/results/asap7/scv_$*/base/1_2_yosys.v
GL_BENCH   = $(if $(GL_VAR_$*),,$(PROJECT)/dv/unit/common/scv_tb_harness.sv $(PROJECT)/dv/unit/$*/tb_$*.sv)

gl: $(addprefix gl-,$(GL_UNITS))

$(addprefix gl-,$(GL_UNITS)): gl-%:
	$(ORFS) DESIGN_NAME=scv_$* synth
	$(MAKE) -C $(PROJECT)/dv/unit/$* $(GL_TARGET_$*) BUILD_ROOT=$(PROJECT)/build/gl \
	  SIM_DEFINES="+define+SCV_GATE_LEVEL -Wno-PINNOTFOUND" \
	  $(or $(GL_VAR_$*),SRCS)="$(GL_SRCS) $(GL_NETLIST) $(GL_BENCH)"
	python3 $(PROJECT)/scripts/gl_reset_check.py --top scv_$* --out $(PROJECT)/build/gl/$*/reset \
	  --netlist $(GL_NETLIST) $(addprefix --payload ,$(GL_PAYLOAD_$*))

$(addprefix pnr-small-,$(SMALL_UNITS)): pnr-small-%:
	$(ORFS) DESIGN_NAME=$* SCV_SIZE=small finish
	$(ORFS) DESIGN_NAME=$* SCV_SIZE=small $(CHECK)
