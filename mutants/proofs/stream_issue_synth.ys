read_slang --ignore-assertions -D SYNTHESIS --top bnt_twiddle_stream -G LOG_ONCHIP=4 -G FIELD_W=16 -G MODULUS=256'h3001 {design}/rtl/bnt_pkg.sv {design}/rtl/common/bnt_ram_1r1w.sv {design}/rtl/twiddle/bnt_twiddle_pkg.sv {design}/rtl/twiddle/bnt_twiddle_stream.sv
