`verilator_config

// package constants and decoders that other units use
lint_off -rule UNUSEDPARAM -file "*rtl/bnt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*dma/bnt_dma_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/msm/bnt_msm_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnt_pkg.sv" -match "*function variable*'s'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/msm/bnt_msm_pkg.sv" -match "*function variable*"
