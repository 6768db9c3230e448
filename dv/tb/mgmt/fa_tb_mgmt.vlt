`verilator_config

// Build the router once and share it between all tiles
hier_block -module "fa_tb_router_block"
