bnt_msm_reduce_pkg.sv
bnt_msm_reduce_chains.sv
bnt_msm_reduce.sv
