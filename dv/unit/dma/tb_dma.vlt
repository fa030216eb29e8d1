// Signals that the DMA bench reaches through VPI
`verilator_config

// Harness ports
public_flat_rw -module "tb_dma" -var "*"

// Park output of StopParkTest
public_flat_rd -module "bnv_host_dma" -var "park_valid"
public_flat_rd -module "bnv_host_dma" -var "park_take"
public_flat_rd -module "bnv_host_dma" -var "park_seg"
