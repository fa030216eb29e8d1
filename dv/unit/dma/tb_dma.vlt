// Signals that the DMA bench reaches through VPI
`verilator_config

// Harness ports
public_flat_rw -module "tb_dma" -var "*"
