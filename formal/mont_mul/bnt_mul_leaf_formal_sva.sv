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
