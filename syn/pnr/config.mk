# OpenROAD flow configuration of one router block on ASAP7, chosen by BLOCK
FA_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BLOCK   ?= fa_flush_unit

export FA_BLOCK           = $(BLOCK)
export DESIGN_NICKNAME    = $(BLOCK)
export PLATFORM           = asap7

# Every block is read with its flat-port wrapper. The local input slice is the
# input slice wrapper built for the local port.
ifeq ($(BLOCK),fa_input_slice_local)
export DESIGN_NAME        = fa_input_slice_flat
export VERILOG_TOP_PARAMS = PortId 4
else
export DESIGN_NAME        = $(BLOCK)_flat
endif
export VERILOG_FILES      = $(addprefix $(FA_ROOT)/,$(shell grep '^rtl/' $(FA_ROOT)/rtl/fa_router.f)) \
                            $(FA_ROOT)/syn/pnr/$(DESIGN_NAME).sv
export SDC_FILE           = $(FA_ROOT)/syn/pnr/constraint.sdc
export POST_FINAL_REPORT_TCL = $(FA_ROOT)/syn/pnr/signoff.tcl
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# Slow and fast corners
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export PLACE_DENSITY      = 0.60
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN  = 20

# The input slices carry the table macro, 166.6 um tall, and two slot memory
# macros, so their die is set by hand. The output and local slices have about
# 1,100 and 1,400 pins and few cells, so their die is sized for the pins.
ifneq ($(filter fa_input_slice fa_input_slice_local,$(BLOCK)),)
export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                            $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                            $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY    = fake.*
export MACRO_PLACE_HALO   = 2 2
export DIE_AREA           = 0 0 64 184
export CORE_AREA          = 2 2 62 182
else ifeq ($(BLOCK),fa_output_slice)
export CORE_UTILIZATION   = 15
else ifeq ($(BLOCK),fa_local_slice)
export CORE_UTILIZATION   = 20
else
export CORE_UTILIZATION   = 40
endif
