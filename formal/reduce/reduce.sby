[tasks]
k1s4 induction
k2s4 induction
k4s2 induction
k2s2t induction

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
k1s4: read_slang --ignore-assertions --top bnt_msm_reduce_formal -G WINDOWS_PER_PASS=1 bnt_pkg.sv bnt_msm_pkg.sv bnt_msm_reduce_pkg.sv bnt_ram_1r1w.sv bnt_msm_reduce_first.sv bnt_msm_reduce_second.sv bnt_msm_reduce_chains.sv bnt_msm_reduce.sv bnt_msm_reduce_formal.sv
k2s4: read_slang --ignore-assertions --top bnt_msm_reduce_formal bnt_pkg.sv bnt_msm_pkg.sv bnt_msm_reduce_pkg.sv bnt_ram_1r1w.sv bnt_msm_reduce_first.sv bnt_msm_reduce_second.sv bnt_msm_reduce_chains.sv bnt_msm_reduce.sv bnt_msm_reduce_formal.sv
k4s2: read_slang --ignore-assertions --top bnt_msm_reduce_formal -G WINDOWS_PER_PASS=4 -G REDUCE_SEGMENTS=2 bnt_pkg.sv bnt_msm_pkg.sv bnt_msm_reduce_pkg.sv bnt_ram_1r1w.sv bnt_msm_reduce_first.sv bnt_msm_reduce_second.sv bnt_msm_reduce_chains.sv bnt_msm_reduce.sv bnt_msm_reduce_formal.sv
k2s2t: read_slang --ignore-assertions --top bnt_msm_reduce_formal -G REDUCE_SEGMENTS=2 -G PRIORITY_T_FIRST=1 bnt_pkg.sv bnt_msm_pkg.sv bnt_msm_reduce_pkg.sv bnt_ram_1r1w.sv bnt_msm_reduce_first.sv bnt_msm_reduce_second.sv bnt_msm_reduce_chains.sv bnt_msm_reduce.sv bnt_msm_reduce_formal.sv
cutpoint bnt_msm_reduce_formal/w:u_dut.u_chain_a.o_rdata bnt_msm_reduce_formal/w:u_dut.u_chain_b.o_rdata bnt_msm_reduce_formal/w:u_dut.u_chain_c.o_rdata bnt_msm_reduce_formal/w:u_dut.u_windows.o_rdata
read_verilog -formal -sv bnt_msm_reduce_formal_check.sv
prep -top bnt_msm_reduce_formal_check

[files]
../../rtl/bnt_pkg.sv
../../rtl/msm/bnt_msm_pkg.sv
../../rtl/msm/bnt_msm_reduce_pkg.sv
../../rtl/common/bnt_ram_1r1w.sv
../../rtl/msm/bnt_msm_reduce_first.sv
../../rtl/msm/bnt_msm_reduce_second.sv
../../rtl/msm/bnt_msm_reduce_chains.sv
../../rtl/msm/bnt_msm_reduce.sv
bnt_msm_reduce_formal.sv
bnt_msm_reduce_formal_check.sv
