# =============================================================================
# config.mk
# OpenROAD flow settings for the reduced build and single units
# =============================================================================
FU_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# FU_PNR_UNIT names one unit to lay out alone at full size. Left empty, the
# flow takes fu_top at the reduced size of syn/reduced.mk.
FU_PNR_UNIT ?=

include $(FU_ROOT)/syn/reduced.mk

ifeq ($(strip $(FU_PNR_UNIT)),)
FU_PNR_PARAMS ?= $(FU_REDUCED_PARAMS)
FU_PNR_NAME   := fu_top
FU_PNR_NICK   := fusilier_pf
else
FU_PNR_PARAMS ?=
FU_PNR_NAME   := $(FU_PNR_UNIT)
FU_PNR_NICK   := fusilier_pf_$(patsubst fu_%,%,$(FU_PNR_UNIT))
endif

# Register files that the RAM wrapper can select for a 1R1W store
FU_MACROS ?= fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

FU_FILE_LIST := $(shell awk '!/^[[:space:]]*(\/\/|\#)/ { for (i = 1; i <= NF; i++) \
  if ($$i ~ /\.s?v$$/) print $$i }' $(FU_ROOT)/rtl/fu.f) \
  rtl/asap7/fu_ram_1r1w_asap7.v

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME          = $(FU_PNR_NAME)
export DESIGN_NICKNAME      = $(FU_PNR_NICK)
export VERILOG_FILES        = $(sort $(foreach file,$(FU_FILE_LIST),$(if $(filter /%,$(file)),$(file),$(FU_ROOT)/$(file))))
export VERILOG_INCLUDE_DIRS = $(FU_ROOT)/rtl/include
export VERILOG_DEFINES      = -D FU_ASAP7_MACROS
export VERILOG_TOP_PARAMS   = $(FU_PNR_PARAMS)
export SDC_FILE             = $(FU_ROOT)/syn/fu_constraints.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_SLANG_ARGS     = --allow-use-before-declare
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE      :=

# -----------------------------------------------------------------------------
# Macros and corners
# -----------------------------------------------------------------------------
export ADDITIONAL_LEFS      = $(foreach macro,$(FU_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS      = $(foreach macro,$(FU_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY      = fake.*
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
include $(FU_ROOT)/syn/orfs/floorplan.mk
export NUM_CORES           ?= $(shell nproc)

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold is repaired to 20 ps, because routed parasitics moved a repaired path of
# fu_out to -0.03 ps at the slow corner.
export HOLD_SLACK_MARGIN    = 20
