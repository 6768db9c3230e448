rtl/fa_lru_arb_chk.sv
rtl/fa_alloc_grant_chk.sv
rtl/fa_input_port_chk.sv
rtl/fa_route_unit_chk.sv
rtl/fa_route_table_chk.sv
rtl/fa_alloc_in_chk.sv
rtl/fa_alloc_out_chk.sv
rtl/fa_alloc_local_chk.sv
rtl/fa_output_port_chk.sv
rtl/fa_flush_unit_chk.sv
rtl/fa_local_port_chk.sv
rtl/fa_mgmt_chk.sv
rtl/fa_alloc_grant_cov.sv
rtl/fa_alloc_in_cov.sv
rtl/fa_alloc_out_cov.sv
rtl/fa_alloc_local_cov.sv
rtl/fa_route_unit_cov.sv
rtl/fa_output_port_cov.sv
rtl/fa_input_port_cov.sv
rtl/fa_flush_unit_cov.sv
rtl/fa_local_port_cov.sv
rtl/fa_mgmt_cov.sv
