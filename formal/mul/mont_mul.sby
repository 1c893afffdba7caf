[tasks]
reduce
full

[options]
mode bmc
reduce: depth 8
full: depth 37

[engines]
smtbmc bitwuzla

[script]
reduce: read_slang -D SYNTHESIS --top bnt_mul_reduce_formal bnt_pkg.sv bnt_prefix_adder.sv bnt_mul_delay.sv bnt_mul_tree.sv bnt_mul_adder.sv bnt_mul_low.sv bnt_mul_reduce.sv bnt_mul_reduce_formal.sv
reduce: prep -top bnt_mul_reduce_formal
full: read_slang -D SYNTHESIS --top bnt_mont_mul_formal bnt_pkg.sv bnt_prefix_adder.sv bnt_mul_delay.sv bnt_mul_tree.sv bnt_mul_adder.sv bnt_mul_split.sv bnt_mul_leaf.sv bnt_mul_product.sv bnt_mul_low.sv bnt_mul_reduce.sv bnt_mont_mul.sv bnt_mont_mul_formal.sv
full: prep -top bnt_mont_mul_formal

[files]
../../rtl/bnt_pkg.sv
../../rtl/common/bnt_prefix_adder.sv
../../rtl/mul/bnt_mul_delay.sv
../../rtl/mul/bnt_mul_tree.sv
../../rtl/mul/bnt_mul_adder.sv
../../rtl/mul/bnt_mul_split.sv
../../rtl/mul/bnt_mul_leaf.sv
../../rtl/mul/bnt_mul_product.sv
../../rtl/mul/bnt_mul_low.sv
../../rtl/mul/bnt_mul_reduce.sv
../../rtl/mul/bnt_mont_mul.sv
bnt_mont_mul_formal.sv
bnt_mul_reduce_formal.sv
