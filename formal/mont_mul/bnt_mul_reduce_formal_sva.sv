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
