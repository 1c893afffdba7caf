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
