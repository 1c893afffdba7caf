`verilator_config

// package constants that only some units, builds or the testbench use
lint_off -rule UNUSEDPARAM -file "*rtl/bnt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/msm/bnt_msm_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnt_pkg.sv" -match "*function variable*'s'*"

// a delay of zero stages is a wire and leaves its clock unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/mul/bnt_mul_delay.sv" -match "*'i_clk'*"

// the ring index and interrupt bit of a job belong to the queue, and read errors are never writes
lint_off -rule UNUSEDSIGNAL -file "*rtl/msm/bnt_msm_ctrl.sv" -match "*'i_job'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/msm/bnt_msm_ctrl.sv" -match "*'desc_r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/msm/bnt_msm_ctrl.sv" -match "*'i_read_error'*"
