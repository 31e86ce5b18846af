# Gate-level sources shared by the unit and top-level netlist runs
GL_DIR    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
FLOW_HOME ?= /opt/orfs/flow
GL_WORK   ?= $(abspath $(GL_DIR)/../../build/syn)

# The PDK's sequential cells are replaced by scv_gl_cells.v, because its
# set/reset flop races in Verilator at zero delay
GL_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS    = $(wildcard $(addprefix $(GL_CELL_DIR)/*_,$(addsuffix _RVT_*.v,AO OA INVBUF SIMPLE))) \
              $(GL_CELL_DIR)/empty.v $(GL_DIR)/scv_gl_cells.v
GL_MACROS   = $(GL_DIR)/scv_gl_macros.v

# Flat netlist of a unit from the flow's synthesis step
gl_netlist = $(GL_WORK)/results/asap7/scv_$(1)/base/1_2_yosys.v
