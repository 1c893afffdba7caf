common/bnt_prefix_adder.sv
mul/bnt_mul_delay.sv
mul/bnt_mul_tree.sv
mul/bnt_mul_adder.sv
mul/bnt_mul_split.sv
mul/bnt_mul_leaf.sv
mul/bnt_mul_product.sv
mul/bnt_mul_low.sv
mul/bnt_mul_reduce.sv
mul/bnt_mont_mul.sv
