twiddle/bnt_twiddle_pkg.sv
twiddle/bnt_twiddle_ram.sv
twiddle/bnt_twiddle_stream.sv
twiddle/bnt_twiddle_schedule.sv
twiddle/bnt_twiddle.sv
