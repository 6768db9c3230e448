# OpenROAD flow configuration of the full router on ASAP7
FA_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME        = fa_router
export DESIGN_NICKNAME    = fa_router
export PLATFORM           = asap7

export VERILOG_FILES      = $(addprefix $(FA_ROOT)/,$(shell grep '^rtl/' $(FA_ROOT)/rtl/fa_router.f))
export SDC_FILE           = $(FA_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Route table and slot memory macros
export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                            $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                            $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY    = fake.*
export MACRO_PLACE_HALO   = 2 2

# Slow and fast corners
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE    :=

export CORE_UTILIZATION   = 40
export PLACE_DENSITY      = 0.60
