`verilator_config

// Build the router once and share it between all tiles of the torus
hier_block -module "fa_tb_router_block"
