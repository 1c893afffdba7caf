../../rtl/bnt_pkg.sv
-F ../../rtl/dma.f
../../rtl/common/bnt_ram_1r1w.sv
../../rtl/spad/bnt_spad.sv
../../rtl/seq/bnt_seq_bitrev.sv
../../rtl/seq/bnt_seq_first_error.sv
../tb/bnt_tb_pkg.sv
../tb/bnt_axi_mem.sv
bnt_reversal_harness.sv
bnt_reversal_tb.sv
