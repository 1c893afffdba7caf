../../rtl/bnt_pkg.sv
-F ../../rtl/dma.f
bnt_dma_tb.sv
