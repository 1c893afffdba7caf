[tasks]
prefix parts
adder parts
adder_wide parts
leaf parts
tree parts
product parts
low parts
reduce
full

[options]
parts: mode prove
prefix: depth 2
adder: depth 5
adder_wide: depth 8
leaf: depth 3
tree: depth 1
low: depth 3
product: depth 4
reduce: mode bmc
reduce: depth 8
full: mode bmc
full: depth 36

[engines]
smtbmc bitwuzla

[script]
prefix: read_slang -D SYNTHESIS --top bnt_prefix_adder_formal bnt_prefix_adder.sv bnt_prefix_adder_formal.sv
prefix: prep -top bnt_prefix_adder_formal
adder: read_slang -D SYNTHESIS --top bnt_mul_adder_formal bnt_pkg.sv bnt_prefix_adder.sv bnt_mul_adder.sv bnt_mul_adder_formal.sv
adder: prep -top bnt_mul_adder_formal
adder_wide: read_slang -D SYNTHESIS --top bnt_mul_adder_formal -G FIRST=15 -G LAST=16 bnt_pkg.sv bnt_prefix_adder.sv bnt_mul_adder.sv bnt_mul_adder_formal.sv
adder_wide: prep -top bnt_mul_adder_formal
leaf: read_slang -D SYNTHESIS --top bnt_mul_leaf_formal bnt_pkg.sv bnt_prefix_adder.sv bnt_mul_tree.sv bnt_mul_adder.sv bnt_mul_leaf.sv bnt_mul_leaf_formal.sv
leaf: prep -top bnt_mul_leaf_formal
tree: read_slang -D SYNTHESIS --top bnt_mul_tree_formal bnt_pkg.sv bnt_mul_tree.sv bnt_mul_tree_formal.sv
tree: prep -top bnt_mul_tree_formal
product: read_slang -D SYNTHESIS --top bnt_mul_product_formal bnt_pkg.sv bnt_prefix_adder.sv bnt_mul_delay.sv bnt_mul_tree.sv bnt_mul_adder.sv bnt_mul_split.sv bnt_mul_leaf.sv bnt_mul_product.sv bnt_mul_product_formal.sv
product: cutpoint bnt_mul_product_formal/w:u_dut.leaf_product bnt_mul_product_formal/w:u_dut.sum bnt_mul_product_formal/w:u_dut.carry
product: prep -top bnt_mul_product_formal
low: read_slang -D SYNTHESIS --top bnt_mul_low_formal bnt_pkg.sv bnt_prefix_adder.sv bnt_mul_tree.sv bnt_mul_adder.sv bnt_mul_low.sv bnt_mul_low_formal.sv
low: prep -top bnt_mul_low_formal
reduce: read_slang -D SYNTHESIS --top bnt_mul_reduce_formal bnt_pkg.sv bnt_prefix_adder.sv bnt_mul_delay.sv bnt_mul_tree.sv bnt_mul_adder.sv bnt_mul_low.sv bnt_mul_reduce.sv bnt_mul_reduce_formal.sv
reduce: prep -top bnt_mul_reduce_formal
full: read_slang -D SYNTHESIS --top bnt_mont_mul_formal bnt_pkg.sv bnt_prefix_adder.sv bnt_mul_delay.sv bnt_mul_tree.sv bnt_mul_adder.sv bnt_mul_split.sv bnt_mul_leaf.sv bnt_mul_product.sv bnt_mul_low.sv bnt_mul_reduce.sv bnt_mont_mul.sv bnt_mont_mul_formal.sv
full: cutpoint bnt_mont_mul_formal/w:u_dut.product_lo bnt_mont_mul_formal/w:u_dut.product_hi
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
bnt_prefix_adder_formal.sv
bnt_mul_adder_formal.sv
bnt_mul_leaf_formal.sv
bnt_mul_tree_formal.sv
bnt_mul_product_formal.sv
bnt_mul_low_formal.sv
bnt_mul_reduce_formal.sv
bnt_mont_mul_formal.sv
