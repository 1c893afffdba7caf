read_slang --ignore-assertions -D SYNTHESIS --top bnt_twiddle_ram -G LANES=4 -G LOG_ONCHIP=4 -G FIELD_W=16 {design}/rtl/common/bnt_ram_1r1w.sv {design}/rtl/twiddle/bnt_twiddle_ram.sv
