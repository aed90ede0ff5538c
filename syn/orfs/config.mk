# make -C $FLOW_HOME DESIGN_CONFIG=<this file> DESIGN_NAME=<unit>
# One config serves every unit, and DESIGN_NAME picks the top module.

export PLATFORM = asap7

PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME ?= cmg_noc_router
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# sources
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell sed -e 's,//.*,,' $(PROJECT_ROOT)/rtl/cmg.f))
export SDC_FILE = $(PROJECT_ROOT)/syn/orfs/constraints.sdc

# SYNTHESIS drops the concurrent assertions. Unit tops elaborate with their
# default parameters (CmgCfgSmall), so no wrapper is needed.
export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES = -D SYNTHESIS
export SYNTH_ARGS ?= -noabc
export SYNTH_HIERARCHICAL = 1

# RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# The fakeregfile liberty has one corner only, so both corners read it.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Adders go through the Kogge-Stone map of synth, not the platform full-adder cells.
export ADDER_MAP_FILE =

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
