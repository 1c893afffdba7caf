read_slang --ignore-assertions -D SYNTHESIS --top bnt_msm_sched -G FIELD_W=8 -G MODULUS=384'hfb -G WINDOW_BITS=4 -G WINDOWS_PER_PASS=1 {design}/rtl/bnt_pkg.sv {design}/rtl/common/bnt_prefix_adder.sv {design}/rtl/common/bnt_ram_1r1w.sv {design}/rtl/common/bnt_fifo.sv {design}/rtl/msm/bnt_msm_pkg.sv {design}/rtl/msm/bnt_msm_sched.sv
