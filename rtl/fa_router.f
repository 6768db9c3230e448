-Irtl
rtl/fa_pkg.sv
rtl/fa_link_if.sv
rtl/fa_route_if.sv
rtl/fa_slot_if.sv
rtl/fa_nom_if.sv
rtl/fa_grant_if.sv
rtl/fa_out_if.sv
rtl/fa_tok_if.sv
rtl/fa_ej_if.sv
rtl/fa_mq_if.sv
rtl/fa_inj_if.sv
rtl/fa_table_if.sv
rtl/fa_flush_src_if.sv
rtl/fa_flush_csr_if.sv
rtl/fa_sram_sp.sv
rtl/fa_slot_mem.sv
rtl/fa_lru_arb.sv
rtl/fa_alloc_grant.sv
rtl/fa_route_table.sv
rtl/fa_route_unit.sv
rtl/fa_input_port.sv
rtl/fa_alloc_in.sv
rtl/fa_input_slice.sv
rtl/fa_alloc_out.sv
rtl/fa_output_port.sv
rtl/fa_output_slice.sv
rtl/fa_alloc_local.sv
rtl/fa_local_port.sv
rtl/fa_local_slice.sv
rtl/fa_flush_unit.sv
rtl/fa_mgmt_errors.sv
rtl/fa_mgmt_regs.sv
rtl/fa_mgmt_remote.sv
rtl/fa_mgmt_responder.sv
rtl/fa_mgmt.sv
rtl/fa_router.sv
