bnt_msm_reduce_pkg.sv
bnt_msm_reduce_first.sv
bnt_msm_reduce_second.sv
bnt_msm_reduce_chains.sv
bnt_msm_reduce.sv
