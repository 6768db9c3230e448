-Idv/tb/router
dv/tb/common/fa_tb_pkg.sv
dv/tb/common/fa_tb_apb.sv
dv/tb/common/fa_tb_core.sv
dv/tb/common/fa_tb_link_peer.sv
dv/tb/router/tb_router.sv
