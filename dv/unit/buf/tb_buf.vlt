// Signals that the data buffer bench reaches through VPI
`verilator_config

// Harness ports
public_flat_rw -module "tb_buf" -var "*"
