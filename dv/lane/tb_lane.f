../../rtl/bnt_pkg.sv
-F ../../rtl/mont_mul.f
-F ../../rtl/datapath.f
tb_lane.sv
