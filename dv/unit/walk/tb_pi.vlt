// Signals that the protection engine testbench reaches through VPI
`verilator_config

// Harness ports
public_flat_rw -module "tb_pi" -var "*"
