read_slang --ignore-assertions -D SYNTHESIS --top bnt_twiddle -G LANES=1 -G LOG_ONCHIP=4 -G FIELD_W=16 -G MODULUS=256'h3001 {design}/rtl/bnt_pkg.sv -F {design}/rtl/mont_mul.f {design}/rtl/common/bnt_ram_1r1w.sv -F {design}/rtl/twiddle.f
