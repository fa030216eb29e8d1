rtl/dma/bnv_host_dma.sv
