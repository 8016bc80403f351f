export PLATFORM = asap7
export DESIGN_NAME ?= cpf_top
export CPF_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES = $(addprefix $(CPF_ROOT)/,$(shell cat $(CPF_ROOT)/rtl/cpf_top.f))
export SDC_FILE = $(CPF_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 0

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

ifeq ($(DIE_AREA),)
export CORE_UTILIZATION ?= 45
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Repair aims above zero slack because the parasitics of detailed routing come out
# slightly worse than those of global routing that the last repair sees.
export SETUP_SLACK_MARGIN ?= 20
export HOLD_SLACK_MARGIN ?= 10

# The correlation table alone is laid out at 32 entries (about 37,000 cells), because
# its full 64 entries (about 72,000 cells) would need about 22 GB at the memory that
# 60,000 cells took, more than a 24 GB machine leaves beside the other jobs.
ifeq ($(DESIGN_NAME),cpf_corr_table)
export VERILOG_TOP_PARAMS = CT_ENTRIES 32
endif
