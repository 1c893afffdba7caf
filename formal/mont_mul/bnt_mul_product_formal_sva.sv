module bnt_mul_product_formal_sva
  import bnt_pkg::*;
#(
    parameter int unsigned FIELD_W = 16,
    parameter int unsigned LEAF_W = 5,
    parameter int unsigned SPLIT_LATENCY = 2,
    parameter int unsigned ADD_LATENCY = 1,
    parameter int unsigned PRODUCT_LATENCY = 8
) (
    input logic                                 i_clk,
    input logic [           7:0]                i_steps,
    input logic [   FIELD_W-1:0]                i_a,
    input logic [   FIELD_W-1:0]                i_b,
    input logic [MUL_LEAVES-1:0][   LEAF_W-1:0] i_a_split,
    input logic [MUL_LEAVES-1:0][   LEAF_W-1:0] i_b_split,
    input logic [MUL_LEAVES-1:0][   LEAF_W-1:0] i_x_leaf,
    input logic [MUL_LEAVES-1:0][   LEAF_W-1:0] i_y_leaf,
    input logic [MUL_LEAVES-1:0][2*FIELD_W-1:0] i_leaf_rows,
    input logic [MUL_LEAVES-1:0][2*FIELD_W-1:0] i_leaf_weighted,
    input logic [ 2*FIELD_W-1:0]                i_tree_total,
    input logic [   FIELD_W-1:0]                i_product_lo,
    input logic [   FIELD_W-1:0]                i_product_hi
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
      i_product_lo ==
      $past(DOUBLE_W'(i_a) * DOUBLE_W'(i_b), PRODUCT_LATENCY) % (DOUBLE_W'(1) << FIELD_W) &&
      i_product_hi == $past(DOUBLE_W'(i_a) * DOUBLE_W'(i_b), PRODUCT_LATENCY + 1) >> FIELD_W);

endmodule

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
