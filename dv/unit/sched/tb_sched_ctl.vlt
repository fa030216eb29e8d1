// Signals that the splitter bench reaches through VPI
`verilator_config

// Harness ports
public_flat_rw -module "tb_sched_ctl" -var "*"
