[tasks]
ring5

[options]
mode bmc
depth 28

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top bnt_cmd_queue_formal -G RING_SIZE=5 bnt_pkg.sv bnt_cmd_queue.sv bnt_cmd_queue_formal.sv
read_verilog -formal -sv bnt_cmd_queue_formal_check.sv
prep -top bnt_cmd_queue_formal_check

[files]
../../rtl/bnt_pkg.sv
../../rtl/cmdq/bnt_cmd_queue.sv
bnt_cmd_queue_formal.sv
bnt_cmd_queue_formal_check.sv
