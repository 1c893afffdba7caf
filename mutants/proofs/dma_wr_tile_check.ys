read_slang --ignore-assertions -D SYNTHESIS --top bnt_dma_wr -G LOG_ONCHIP=4 -G FIELD_W=16 {design}/rtl/bnt_pkg.sv {design}/rtl/common/bnt_fifo.sv {design}/rtl/dma/bnt_dma_pkg.sv {design}/rtl/dma/bnt_dma_wr_read.sv {design}/rtl/dma/bnt_dma_wr.sv
