`verilator_config

// package constants that other units of the engine use
lint_off -rule UNUSEDPARAM -file "*rtl/bnt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/msm/bnt_msm_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnt_pkg.sv" -match "*function variable*'s'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/msm/bnt_msm_pkg.sv" -match "*function variable*"

// a delay of zero stages is a wire and leaves its clock unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/mul/bnt_mul_delay.sv" -match "*'i_clk'*"
