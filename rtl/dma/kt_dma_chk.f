rtl/dma/kt_dma_rd_chk.sv
rtl/dma/kt_dma_wr_chk.sv
rtl/dma/kt_dma_binds.sv
