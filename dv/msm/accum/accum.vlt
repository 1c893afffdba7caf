`verilator_config

// package constants that other units of the engine use
lint_off -rule UNUSEDPARAM -file "*rtl/bnt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/msm/bnt_msm_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnt_pkg.sv" -match "*function variable*'s'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/msm/bnt_msm_pkg.sv" -match "*function variable*"
