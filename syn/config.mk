# ============================================================================
# config.mk : ASAP7 flow setup for cfy_top and its units
# ============================================================================

CFY_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

# ----------------------------------------------------------------------------
# Design and sources
# ----------------------------------------------------------------------------

# CFY_UNIT selects one unit as the top (same SDC). CFY_RTL points at the RTL
# tree to read, normally a snapshot taken by mk/synth.mk. CFY_DEFINES adds
# Verilog defines, for example -DCFY_REDUCED for the reduced package.
CFY_UNIT    ?=
CFY_RTL     ?= $(CFY_SYN_DIR)/../rtl
CFY_DEFINES ?=

export PLATFORM        = asap7
export DESIGN_NAME     = $(if $(CFY_UNIT),$(CFY_UNIT),cfy_top)
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Packages first, then every module under rtl/. slang reads them all at once.
export VERILOG_FILES        = $(CFY_RTL)/pkg/cfy_pkg.sv \
                              $(CFY_RTL)/pkg/cfy_regs_pkg.sv \
                              $(sort $(wildcard $(CFY_RTL)/common/*.sv \
                                                $(CFY_RTL)/core/*.sv \
                                                $(CFY_RTL)/shell/*.sv))
export VERILOG_INCLUDE_DIRS = $(CFY_RTL)/include
export VERILOG_DEFINES      = $(strip -DCFY_ASAP7_MACROS $(CFY_DEFINES))
export SDC_FILE             = $(CFY_SYN_DIR)/cfy_top.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Empty, so that abc maps the adders
export ADDER_MAP_FILE     =

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Memory macros
# ----------------------------------------------------------------------------

# Every shape the RAM wrappers can pick under CFY_ASAP7_MACROS. No Verilog
# view is read. slang black-boxes the macros from their liberty files, whose
# pins match the LEF, while the fakeregfile Verilog views do not.
CFY_MACROS = fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
             fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
             fakeram7_64x256 fakeram7_128x64 fakeram7_2048x39 \
             fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach m,$(CFY_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(CFY_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
