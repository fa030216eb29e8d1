rtl/dma/bnv_dma_land_fifo.sv
rtl/dma/bnv_dma_rob.sv
rtl/dma/bnv_dma_fetch_buf.sv
rtl/dma/bnv_dma_rd_client.sv
rtl/dma/bnv_dma_rd.sv
rtl/dma/bnv_dma_merge.sv
rtl/dma/bnv_dma_units.sv
rtl/dma/bnv_dma_place.sv
rtl/dma/bnv_dma_park.sv
rtl/dma/bnv_dma_wr.sv
rtl/dma/bnv_host_dma.sv
