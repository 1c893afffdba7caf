../csr/bnt_perf_counter.sv
bnt_msm_csr.sv
bnt_msm_queue.sv
bnt_msm_ctrl.sv
bnt_msm_top.sv
