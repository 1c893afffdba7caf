bnt_msm_padd_linear.sv
bnt_msm_padd_steps.sv
bnt_msm_padd.sv
