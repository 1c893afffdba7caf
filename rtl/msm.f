bnt_pkg.sv
-F mont_mul.f
common/bnt_ram_1r1w.sv
common/bnt_fifo.sv
msm/bnt_msm_pkg.sv
-F msm/arith.f
-F msm/stream.f
-F msm/accum.f
-F msm/reduce.f
-F msm/control.f
