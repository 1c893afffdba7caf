[tasks]
ring5
reach

[options]
ring5: mode bmc
reach: mode cover
depth 28

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top bnt_cmd_queue_formal -G RING_SIZE=5 bnt_pkg.sv bnt_cmd_queue.sv bnt_cmd_queue_formal.sv
ring5: read_verilog -formal -sv bnt_cmd_queue_formal_check.sv
reach: read_verilog -formal -sv -DCMDQ_REACH bnt_cmd_queue_formal_check.sv
prep -top bnt_cmd_queue_formal_check

[files]
../../rtl/bnt_pkg.sv
../../rtl/cmdq/bnt_cmd_queue.sv
bnt_cmd_queue_formal.sv
bnt_cmd_queue_formal_check.sv
