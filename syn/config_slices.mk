# Synthesis of the router with the slice hierarchy kept, for the block budgets
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export SYNTH_KEEP_MODULES = \
  $(foreach port,0 1 2 3 4,fa_input_slice$$fa_router.g_input[$(port)].u_input_slice) \
  $(foreach port,0 1 2 3,fa_output_slice$$fa_router.g_output[$(port)].u_output_slice) \
  fa_local_slice$$fa_router.u_local_slice \
  fa_flush_unit$$fa_router.u_flush_unit \
  fa_mgmt$$fa_router.u_mgmt
