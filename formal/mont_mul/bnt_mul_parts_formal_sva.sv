module bnt_prefix_adder_formal_sva #(
    parameter int unsigned CONFIGS = 1
) (
    input logic                    i_clk,
    input logic [CONFIGS-1:0][64:0] i_results,
    input logic [CONFIGS-1:0][64:0] i_plains
);

  for (genvar index = 0; index < CONFIGS; index++) begin : g_adder
    prefix_sum :
    assert property (@(posedge i_clk) i_results[index] == i_plains[index]);
  end

endmodule

module bnt_mul_adder_formal_sva #(
    parameter int unsigned CONFIGS = 1,
    parameter int unsigned STAGES[CONFIGS] = '{1}
) (
    input logic                     i_clk,
    input logic [              7:0] i_steps,
    input logic [CONFIGS-1:0][256:0] i_results,
    input logic [CONFIGS-1:0][256:0] i_plains
);

  for (genvar index = 0; index < CONFIGS; index++) begin : g_adder
    adder_sum :
    assert property (@(posedge i_clk)
        i_steps >= STAGES[index] |-> i_results[index] == $past(i_plains[index], STAGES[index]));
  end

endmodule

module bnt_mul_leaf_formal_sva #(
    parameter int unsigned OP_W = 5,
    parameter int unsigned LATENCY = 2
) (
    input logic              i_clk,
    input logic [       7:0] i_steps,
    input logic [  OP_W-1:0] i_x,
    input logic [  OP_W-1:0] i_y,
    input logic [2*OP_W-1:0] i_product
);

  leaf_product :
  assert property (@(posedge i_clk)
      i_steps >= LATENCY |-> i_product == $past((2 * OP_W)'(i_x) * (2 * OP_W)'(i_y), LATENCY));

endmodule

module bnt_mul_tree_formal_sva #(
    parameter int unsigned ROWS = 126,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LATENCY = 3
) (
    input logic                       i_clk,
    input logic [              7:0] i_steps,
    input logic [ROWS-1:0][WIDTH-1:0] i_rows,
    input logic [WIDTH-1:0]           i_sum,
    input logic [WIDTH-1:0]           i_carry
);

  logic [WIDTH-1:0] total;

  always_comb begin
    total = '0;
    for (int row = 0; row < ROWS; row++) total += i_rows[row];
  end

  tree_sum :
  assert property (@(posedge i_clk) i_steps >= LATENCY |-> i_sum + i_carry == $past(total, LATENCY));

endmodule

module bnt_mul_product_formal_sva
  import bnt_pkg::*;
#(
    parameter int unsigned FIELD_W = 16,
    parameter int unsigned LEAF_W = 5,
    parameter int unsigned SPLIT_LATENCY = 3,
    parameter int unsigned ADD_LATENCY = 1,
    parameter int unsigned PRODUCT_LATENCY = 9
) (
    input logic                                      i_clk,
    input logic [                               7:0] i_steps,
    input logic [                       FIELD_W-1:0] i_a,
    input logic [                       FIELD_W-1:0] i_b,
    input logic [  MUL_LEAVES-1:0][       LEAF_W-1:0] i_a_split,
    input logic [  MUL_LEAVES-1:0][       LEAF_W-1:0] i_b_split,
    input logic [  MUL_LEAVES-1:0][       LEAF_W-1:0] i_x_leaf,
    input logic [  MUL_LEAVES-1:0][       LEAF_W-1:0] i_y_leaf,
    input logic [  MUL_LEAVES-1:0][   2*FIELD_W-1:0] i_leaf_rows,
    input logic [  MUL_LEAVES-1:0][   2*FIELD_W-1:0] i_leaf_weighted,
    input logic [                     2*FIELD_W-1:0] i_tree_total,
    input logic [                       FIELD_W-1:0] i_product_lo,
    input logic [                       FIELD_W-1:0] i_product_hi
);

  localparam int unsigned DOUBLE_W = 2 * FIELD_W;

  product_split :
  assert property (@(posedge i_clk)
      i_steps >= SPLIT_LATENCY |->
      i_x_leaf == $past(i_a_split, SPLIT_LATENCY) && i_y_leaf == $past(i_b_split, SPLIT_LATENCY));

  // rows and sums carry unknown values in a four-state run until the pipeline is full
  product_rows :
  assert property (@(posedge i_clk) i_steps > PRODUCT_LATENCY |-> i_leaf_rows == i_leaf_weighted);

  product_add :
  assert property (@(posedge i_clk)
      i_steps > PRODUCT_LATENCY |->
      i_product_lo == $past(i_tree_total[FIELD_W-1:0], ADD_LATENCY) &&
      i_product_hi == $past(i_tree_total[DOUBLE_W-1:FIELD_W], ADD_LATENCY + 1));

  // the composed claim, which the proofs give only together with the tree, leaf and
  // karatsuba identity
  product_value :
  assert property (@(posedge i_clk)
      i_steps > PRODUCT_LATENCY |->
      i_product_lo == $past(DOUBLE_W'(i_a) * DOUBLE_W'(i_b), PRODUCT_LATENCY) % (DOUBLE_W'(1) << FIELD_W) &&
      i_product_hi == $past(DOUBLE_W'(i_a) * DOUBLE_W'(i_b), PRODUCT_LATENCY + 1) >> FIELD_W);

endmodule

module bnt_mul_low_formal_sva #(
    parameter int unsigned FIELD_W = 16,
    parameter logic [FIELD_W-1:0] Q = 16'h2fff,
    parameter int unsigned LATENCY = 2
) (
    input logic               i_clk,
    input logic [        7:0] i_steps,
    input logic [FIELD_W-1:0] i_product_lo,
    input logic [FIELD_W-1:0] i_m
);

  low_product :
  assert property (@(posedge i_clk)
      i_steps >= LATENCY |-> i_m == FIELD_W'($past(i_product_lo * Q, LATENCY)));

endmodule

module bnt_mul_reduce_formal_sva #(
    parameter int unsigned FIELD_W = 16,
    parameter logic [FIELD_W-1:0] P = 16'h3001,
    parameter int unsigned LATENCY = 5
) (
    input logic                 i_clk,
    input logic [          7:0] i_steps,
    input logic [2*FIELD_W-1:0] i_product,
    input logic [  FIELD_W-1:0] i_c
);

  localparam int unsigned DOUBLE_W = 2 * FIELD_W;

  reduce_bound :
  assert property (@(posedge i_clk) i_steps >= LATENCY |-> i_c < P);

  reduce_identity :
  assert property (@(posedge i_clk)
      i_steps >= LATENCY |->
      ((DOUBLE_W + 1)'(i_c) << FIELD_W) % (DOUBLE_W + 1)'(P) ==
      (DOUBLE_W + 1)'($past(i_product, LATENCY)) % (DOUBLE_W + 1)'(P));

endmodule

bind bnt_prefix_adder_formal bnt_prefix_adder_formal_sva #(
    .CONFIGS(CONFIGS)
) u_sva (
    .i_clk    (i_clk),
    .i_results(results),
    .i_plains (plains)
);

bind bnt_mul_adder_formal bnt_mul_adder_formal_sva #(
    .CONFIGS(CONFIGS),
    .STAGES (STAGES)
) u_sva (
    .i_clk    (i_clk),
    .i_steps  (steps),
    .i_results(results),
    .i_plains (plains)
);

bind bnt_mul_leaf_formal bnt_mul_leaf_formal_sva #(
    .OP_W   (OP_W),
    .LATENCY(LATENCY)
) u_sva (
    .i_clk    (i_clk),
    .i_steps  (steps),
    .i_x      (i_x),
    .i_y      (i_y),
    .i_product(product)
);

bind bnt_mul_tree_formal bnt_mul_tree_formal_sva #(
    .ROWS   (ROWS),
    .WIDTH  (WIDTH),
    .LATENCY(LATENCY)
) u_sva (
    .i_clk  (i_clk),
    .i_steps(steps),
    .i_rows (i_rows),
    .i_sum  (sum),
    .i_carry(carry)
);

bind bnt_mul_product_formal bnt_mul_product_formal_sva #(
    .FIELD_W        (FIELD_W),
    .LEAF_W         (LEAF_W),
    .SPLIT_LATENCY  (SPLIT_LATENCY),
    .ADD_LATENCY    (ADD_LATENCY),
    .PRODUCT_LATENCY(SPLIT_LATENCY + LEAF_LATENCY + MERGE_LATENCY)
) u_sva (
    .i_clk          (i_clk),
    .i_steps        (steps),
    .i_a            (i_a),
    .i_b            (i_b),
    .i_a_split      (a_split),
    .i_b_split      (b_split),
    .i_x_leaf       (x_leaf),
    .i_y_leaf       (y_leaf),
    .i_leaf_rows    (leaf_rows),
    .i_leaf_weighted(leaf_weighted),
    .i_tree_total   (tree_total),
    .i_product_lo   (product_lo),
    .i_product_hi   (product_hi)
);

bind bnt_mul_low_formal bnt_mul_low_formal_sva #(
    .FIELD_W(FIELD_W),
    .Q      (Q),
    .LATENCY(LATENCY)
) u_sva (
    .i_clk       (i_clk),
    .i_steps     (steps),
    .i_product_lo(i_product_lo),
    .i_m         (m)
);

bind bnt_mul_reduce_formal bnt_mul_reduce_formal_sva #(
    .FIELD_W(FIELD_W),
    .P      (P),
    .LATENCY(LATENCY)
) u_sva (
    .i_clk    (i_clk),
    .i_steps  (steps),
    .i_product(i_product),
    .i_c      (c)
);
