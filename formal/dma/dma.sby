[tasks]
tags

[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top bnt_dma_rd_formal bnt_pkg.sv bnt_dma_pkg.sv bnt_dma_rd.sv bnt_dma_rd_formal.sv
read_verilog -formal -sv bnt_dma_rd_formal_check.sv
prep -top bnt_dma_rd_formal_check

[files]
../../rtl/bnt_pkg.sv
../../rtl/dma/bnt_dma_pkg.sv
../../rtl/dma/bnt_dma_rd.sv
bnt_dma_rd_formal.sv
bnt_dma_rd_formal_check.sv
