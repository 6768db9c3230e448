`verilator_config

// The router as its own block, for mutant builds of the router bench
hier_block -module "fa_router"
