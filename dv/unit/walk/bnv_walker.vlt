// Signals that the walker testbench reaches through VPI
`verilator_config

// Walker ports
public_flat_rw -module "bnv_walker" -var "clk"
public_flat_rw -module "bnv_walker" -var "rst_n"
public_flat_rw -module "bnv_walker" -var "i_*"
public_flat_rw -module "bnv_walker" -var "o_*"
