[tasks]
queue3
queue4
queue8
queue32

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
queue3: read_slang --ignore-assertions --top bnt_msm_sched_formal -G QUEUE_DEPTH=3 bnt_pkg.sv bnt_msm_pkg.sv bnt_fifo.sv bnt_ram_1r1w.sv bnt_prefix_adder.sv bnt_msm_sched.sv bnt_msm_sched_formal.sv
queue4: read_slang --ignore-assertions --top bnt_msm_sched_formal -G QUEUE_DEPTH=4 bnt_pkg.sv bnt_msm_pkg.sv bnt_fifo.sv bnt_ram_1r1w.sv bnt_prefix_adder.sv bnt_msm_sched.sv bnt_msm_sched_formal.sv
queue8: read_slang --ignore-assertions --top bnt_msm_sched_formal -G QUEUE_DEPTH=8 bnt_pkg.sv bnt_msm_pkg.sv bnt_fifo.sv bnt_ram_1r1w.sv bnt_prefix_adder.sv bnt_msm_sched.sv bnt_msm_sched_formal.sv
queue32: read_slang --ignore-assertions --top bnt_msm_sched_formal -G QUEUE_DEPTH=32 bnt_pkg.sv bnt_msm_pkg.sv bnt_fifo.sv bnt_ram_1r1w.sv bnt_prefix_adder.sv bnt_msm_sched.sv bnt_msm_sched_formal.sv
read_verilog -formal -sv bnt_msm_sched_formal_check.sv
prep -top bnt_msm_sched_formal_check

[files]
../../rtl/bnt_pkg.sv
../../rtl/msm/bnt_msm_pkg.sv
../../rtl/common/bnt_fifo.sv
../../rtl/common/bnt_ram_1r1w.sv
../../rtl/common/bnt_prefix_adder.sv
../../rtl/msm/bnt_msm_sched.sv
bnt_msm_sched_formal.sv
bnt_msm_sched_formal_check.sv
