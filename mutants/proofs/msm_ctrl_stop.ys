read_slang --ignore-assertions -D SYNTHESIS --top bnt_msm_ctrl -G FIELD_W=8 -G PASSES=2 {design}/rtl/bnt_pkg.sv {design}/rtl/dma/bnt_dma_pkg.sv {design}/rtl/msm/bnt_msm_pkg.sv {design}/rtl/msm/bnt_msm_ctrl.sv
