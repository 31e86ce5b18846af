# OpenROAD flow configuration, one config for the whole block and for each unit
SYN_DIR        := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR    := $(abspath $(SYN_DIR)/..)

export DESIGN_NAME     ?= scv_demod
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM         = asap7

export VERILOG_FILES   := $(shell cd $(PROJECT_DIR) && $(SYN_DIR)/expand_filelist.sh rtl/scv_demod.f)
export VERILOG_DEFINES  = -DSCV_ASAP7 -DSYNTHESIS
export SDC_FILE         = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

PLATFORM_ASAP7 = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS = $(PLATFORM_ASAP7)/lef/fakeram7_2048x39.lef $(PLATFORM_ASAP7)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_ASAP7)/lib/NLDM/fakeram7_2048x39.lib $(PLATFORM_ASAP7)/lib/NLDM/fakeram7_256x32.lib

export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
