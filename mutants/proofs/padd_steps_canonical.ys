read_slang --ignore-assertions -D SYNTHESIS --top bnt_proof_padd_steps {design}/rtl/bnt_pkg.sv {design}/rtl/common/bnt_prefix_adder.sv {design}/rtl/mul/bnt_mul_delay.sv {design}/rtl/msm/bnt_msm_pkg.sv {design}/rtl/msm/bnt_msm_padd_linear.sv {design}/rtl/msm/bnt_msm_padd_steps.sv {design}/mutants/proofs/bnt_proof_padd_steps.sv
