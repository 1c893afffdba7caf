read_slang --ignore-assertions -D SYNTHESIS --top bnt_msm_csr -G FIELD_W=64 {design}/rtl/bnt_pkg.sv {design}/rtl/msm/bnt_msm_pkg.sv {design}/rtl/csr/bnt_perf_counter.sv {design}/rtl/msm/bnt_msm_csr.sv
