common/bnt_fifo.sv
dma/bnt_dma_pkg.sv
dma/bnt_dma_rd.sv
dma/bnt_dma_wr_read.sv
dma/bnt_dma_wr.sv
