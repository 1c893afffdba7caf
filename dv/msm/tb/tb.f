dv/tb/bnt_tb_pkg.sv
dv/tb/bnt_apb_master.sv
dv/tb/bnt_axi_mem.sv
dv/tb/bnt_stall_count.sv
dv/msm/tb/tb_msm_top.sv
