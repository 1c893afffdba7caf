bnt_msm_buckets.sv
bnt_msm_sched.sv
