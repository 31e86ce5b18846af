# Synthesis of the whole block and layout unit by unit through the OpenROAD flow
FLOW_HOME ?= /opt/orfs/flow
UNITS     ?= scv_front scv_r2c scv_resamp scv_presync scv_fft scv_postsync scv_chest scv_eq scv_demap scv_deint scv_ctrl scv_regs
ORFS       = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(abspath ../build/syn)

.PHONY: synth pnr

synth:
	TMPDIR=/tmp $(ORFS) DESIGN_NAME=scv_demod synth

pnr:
	set -e; for unit in $(UNITS); do \
	  TMPDIR=/tmp $(ORFS) DESIGN_NAME=$$unit DESIGN_NICKNAME=$$unit; \
	done
