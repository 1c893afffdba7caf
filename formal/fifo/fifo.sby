[tasks]
depth3 pdr
depth4 pdr
depth16 induction

[options]
mode prove
induction: depth 6

[engines]
pdr: abc pdr
induction: smtbmc bitwuzla

[script]
depth3: read_slang --ignore-assertions --top bnt_fifo_formal -G WIDTH=8 -G DEPTH=3 bnt_fifo.sv bnt_fifo_formal.sv
depth4: read_slang --ignore-assertions --top bnt_fifo_formal -G WIDTH=8 -G DEPTH=4 bnt_fifo.sv bnt_fifo_formal.sv
depth16: read_slang --ignore-assertions --top bnt_fifo_formal -G WIDTH=8 -G DEPTH=16 bnt_fifo.sv bnt_fifo_formal.sv
read_verilog -formal -sv bnt_fifo_formal_check.sv
prep -top bnt_fifo_formal_check

[files]
../../rtl/common/bnt_fifo.sv
bnt_fifo_formal.sv
bnt_fifo_formal_check.sv
