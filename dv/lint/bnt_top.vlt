`verilator_config

// package constants that only some units, builds or the testbench use
lint_off -rule UNUSEDPARAM -file "*rtl/bnt_pkg.sv"

// the status word leaves out the error address, which goes to descriptor bytes 8 to 15
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnt_pkg.sv" -match "*function variable*'s'*"

// the sequencer takes the common unit parameters and the resident job flow needs neither
lint_off -rule UNUSEDPARAM -file "*rtl/seq/bnt_seq.sv" -match "*'LANES'*"
lint_off -rule UNUSEDPARAM -file "*rtl/seq/bnt_seq.sv" -match "*'LOG_ONCHIP'*"

// a delay of zero stages is a wire and leaves its clock unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/mul/bnt_mul_delay.sv" -match "*'i_clk'*"

// the engine's units pass their 256-bit modulus to the multiplier, which zero-extends it
lint_off -rule WIDTHEXPAND -file "*rtl/mul/bnt_mont_mul.sv" -match "*'MODULUS'*"
