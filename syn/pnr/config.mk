# OpenROAD flow configuration of one router unit on ASAP7, chosen by UNIT
FA_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
UNIT    ?= fa_mc_alloc

export FA_UNIT            = $(UNIT)
export DESIGN_NAME        = $(UNIT)_flat
export DESIGN_NICKNAME    = $(UNIT)
export PLATFORM           = asap7

# Every unit is read with its flat-port wrapper. The input port, route unit and
# output port are laid out as their east instance. The other torus instances
# differ only in the port constants, which pick bits of the configuration and
# token vectors and the turn rule of the route unit, and the local input port
# and route unit drop the torus VC logic. Their port budgets are the worst over
# every instance.
export VERILOG_FILES      = $(addprefix $(FA_ROOT)/,$(shell grep '^rtl/' $(FA_ROOT)/rtl/fa_router.f)) \
                            $(FA_ROOT)/syn/pnr/$(UNIT)_flat.sv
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

# Repair past zero, because detailed routing moves slack by a few picoseconds
# after the last repair and left a hold miss of 0.6 ps at the fast corner. The
# input port is the exception for hold. Its slot memory takes every link flit
# straight from the pins, and a hold margin there asked for more buffers than
# repair_timing may insert, which stopped clock tree synthesis.
export SETUP_SLACK_MARGIN = 20
ifneq ($(UNIT),fa_input_port)
export HOLD_SLACK_MARGIN  = 20
else
export HOLD_SLACK_MARGIN  = 0
endif

# The route unit carries its table macro, which sets the die height
ifneq ($(UNIT),fa_route_unit)
export CORE_UTILIZATION   = 40
else
export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY    = fake.*
export MACRO_PLACE_HALO   = 2 2
export DIE_AREA           = 0 0 90 200
export CORE_AREA          = 2 2 88 198
endif
