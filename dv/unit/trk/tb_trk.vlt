// Signals that the tracker bench reaches through VPI
`verilator_config

// Harness ports
public_flat_rw -module "tb_trk" -var "*"

// Entry valid bits of WalkerSmallestFirstTest
public_flat_rd -module "bnv_trk_table" -var "entry_valid"

// Bitmap stage operations that the walker clear check reads
public_flat_rd -module "bnv_trk_pipe" -var "o_cop_valid"
public_flat_rd -module "bnv_trk_pipe" -var "i_cop_ready"
public_flat_rd -module "bnv_trk_pipe" -var "o_cop"

// Tracker state in the idle time-out message
public_flat_rd -module "bnv_alloc_tracker" -var "pipe_busy"
public_flat_rd -module "bnv_alloc_tracker" -var "dram_idle"
public_flat_rd -module "bnv_alloc_tracker" -var "breq_empty"
public_flat_rd -module "bnv_alloc_tracker" -var "dsm_busy"
public_flat_rd -module "bnv_trk_tags" -var "fill_out_r"
public_flat_rd -module "bnv_trk_cache" -var "park_empty"
public_flat_rd -module "bnv_trk_flush" -var "state_r"
public_flat_rd -module "bnv_trk_miss" -var "busy_r"
