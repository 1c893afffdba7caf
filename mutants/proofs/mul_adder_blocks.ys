read_slang --ignore-assertions -D SYNTHESIS --top bnt_mul_adder -G WIDTH=256 {design}/rtl/bnt_pkg.sv {design}/rtl/common/bnt_prefix_adder.sv {design}/rtl/mul/bnt_mul_adder.sv
