# OpenROAD flow configuration on ASAP7

export PLATFORM = asap7

# A unit is synthesized alone by naming it as the top
export DESIGN_NAME ?= pyr_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export PYR_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Pick the block by its file list, the register file unless told
export PYR_FILE_LIST ?= rtl/pyr.f
export VERILOG_FILES = $(shell sed -n 's|^rtl/|$(PYR_ROOT)/rtl/|p' $(PYR_ROOT)/$(PYR_FILE_LIST))
export VERILOG_INCLUDE_DIRS = $(PYR_ROOT)/rtl
export SDC_FILE = $(PYR_ROOT)/syn/constraint.sdc

# Reduced sizes for layout are passed in as top-level parameters
export VERILOG_TOP_PARAMS ?=

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 1
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Placement is spread out for the detailed router: at 45% utilization and
# 0.55 density the first reduced layout still had 2,000 pin-access violations
# after three router passes of over half an hour each.
export CORE_UTILIZATION ?= 35
export PLACE_DENSITY ?= 0.45

# Keep one free site on each side of every cell in detailed placement. Most
# of those violations were M1 and M2 spacing and end-of-line keep-outs near
# cell pins.
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT ?= 1

# Repair setup and hold to 10 ps of slack in clock tree synthesis and global
# routing, because parasitics extracted from the routed wires can be worse
# than the global route's estimate.
export SETUP_SLACK_MARGIN ?= 10
export HOLD_SLACK_MARGIN ?= 10
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The queue loops over entry pairs, past slang's default unroll limit
export SYNTH_SLANG_ARGS = --unroll-limit=100000
