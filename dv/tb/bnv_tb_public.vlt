// Signals that the testbench reaches through VPI
`verilator_config

// Harness ports and clock gate
public_flat_rw -module "bnv_tb_top" -var "*"

// Front-end stage probes and SQE watchers of cocotb_frontend.py
public_flat_rd -module "bnv_top" -var "sqe"
public_flat_rd -module "bnv_top" -var "sqe_valid"
public_flat_rd -module "bnv_top" -var "sqe_ready"
public_flat_rd -module "bnv_top" -var "disp_valid"
public_flat_rd -module "bnv_top" -var "disp_ready"
public_flat_rd -module "bnv_cmd_table" -var "s1_valid_r"
public_flat_rd -module "bnv_cmd_table" -var "s1_move"
public_flat_rd -module "bnv_cmd_table" -var "check_valid"
public_flat_rd -module "bnv_cmd_table" -var "check_ready_out"
public_flat_rd -module "bnv_cmd_table" -var "queue_idle"
public_flat_rd -module "bnv_sched_ctl" -var "o_unit_valid"
public_flat_rd -module "bnv_sched_lookahead" -var "o_unit_ready"
public_flat_rd -module "bnv_sched_lookahead" -var "o_lk_valid"
public_flat_rd -module "bnv_sched_lookahead" -var "i_lk_ready"
public_flat_rd -module "bnv_sched_lookahead" -var "i_lk_rsp_valid"
public_flat_rd -module "bnv_sched_lookahead" -var "head_valid"
public_flat_rd -module "bnv_sched_lookahead" -var "head_none"
public_flat_rd -module "bnv_sched_lookahead" -var "bind_fire"
public_flat_rd -module "bnv_sched_trk" -var "o_trk_valid"
public_flat_rd -module "bnv_sched_trk" -var "i_trk_ready"
public_flat_rd -module "bnv_top" -var "o_be_req_valid"
public_flat_rd -module "bnv_top" -var "i_be_req_ready"
