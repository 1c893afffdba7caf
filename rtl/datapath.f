common/bnt_ram_1r1w.sv
spad/bnt_spad.sv
lane/bnt_lane_delay.sv
lane/bnt_lane_addsub.sv
lane/bnt_lane.sv
agen/bnt_agen.sv
