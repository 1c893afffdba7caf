[tasks]
order
bad
reach

[options]
order: mode prove
order: depth 3
bad: mode bmc
bad: depth 16
reach: mode cover
reach: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top bnt_msm_loader_formal bnt_pkg.sv bnt_msm_pkg.sv bnt_fifo.sv bnt_ram_1r1w.sv bnt_msm_loader.sv bnt_msm_loader_formal_macro.sv bnt_msm_loader_formal.sv
cutpoint bnt_msm_loader_formal/w:u_dut.u_x_ram.o_rdata bnt_msm_loader_formal/w:u_dut.u_y_ram.o_rdata bnt_msm_loader_formal/w:u_dut.u_scalar_ram.o_rdata
order: read_verilog -formal -sv -DLOADER_ORDER_ONLY bnt_msm_loader_formal_check.sv
bad: read_verilog -formal -sv bnt_msm_loader_formal_check.sv
reach: read_verilog -formal -sv -DLOADER_REACH bnt_msm_loader_formal_check.sv
prep -top bnt_msm_loader_formal_check

[files]
../../rtl/bnt_pkg.sv
../../rtl/msm/bnt_msm_pkg.sv
../../rtl/common/bnt_fifo.sv
../../rtl/common/bnt_ram_1r1w.sv
../../rtl/msm/bnt_msm_loader.sv
bnt_msm_loader_formal_macro.sv
bnt_msm_loader_formal.sv
bnt_msm_loader_formal_check.sv
