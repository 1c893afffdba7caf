../../rtl/bnt_pkg.sv
-F ../../rtl/mont_mul.f
-F ../../rtl/datapath.f
tb_twiddle_model.sv
tb_agen.sv
