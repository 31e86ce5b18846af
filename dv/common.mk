# Shared Verilator settings for unit and top-level testbenches
ROOT       ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SIM_DEFINES ?=
# SIM_DEFINES=+define+SCV_ASAP7 simulates the macro mapping of the RAM
# wrappers, in a build folder of its own
# COVERAGE=1 builds with line and user coverage in a folder of its own, and
# every run writes its counts to a file of its own under build/cov/data
COVERAGE   ?=
BUILD_ROOT ?= $(ROOT)/build$(if $(SIM_DEFINES),/macro)$(if $(COVERAGE),/cov)
PYTHON     ?= python3
VERILATOR  ?= verilator
SIM_SEED   ?= 1

# Random initial state, assertions on, no native tuning. A bench that leaves
# an input of the design unconnected must not build, because the input would
# float silently.
VFLAGS_COMMON = --binary --timing --assert -j 2 \
                --x-assign unique --x-initial unique \
                -Wall -Wno-fatal -Werror-PINMISSING -Wno-DECLFILENAME -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
                -Wno-PINCONNECTEMPTY -Wno-GENUNNAMED \
                -CFLAGS -O1 --top-module $(TB_TOP) $(SIM_DEFINES)

SIM_ARGS_COMMON = +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED)

ifneq ($(COVERAGE),)
VFLAGS_COMMON   += --coverage-line --coverage-user
SIM_ARGS_COMMON += +verilator+coverage+file+$$(mktemp -u -p $(ROOT)/build/cov/data run_XXXXXXXX.dat)
endif

# Verilator builds compile through ccache, so the runtime objects that every
# testbench shares are compiled once per flag set. Paths are taken relative to
# the repository, so the copies of the mutant runs hit the same entries.
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(ROOT)/build/ccache
export CCACHE_BASEDIR := $(ROOT)
export CCACHE_SLOPPINESS := pch_defines,time_macros

# NumPy's BLAS threads spin on every core for a while after import, and the
# model does no linear algebra that would use them
export OPENBLAS_NUM_THREADS ?= 1

PKG_FILES  = $(ROOT)/rtl/pkg/scv_pkg.sv
WRAP_FILES = $(wildcard $(ROOT)/rtl/wrap/*.sv)
HARNESS    = $(ROOT)/dv/unit/common/scv_tb_harness.sv
