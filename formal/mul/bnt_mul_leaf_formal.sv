module bnt_mul_leaf_formal #(
    parameter int unsigned OP_W = 5,
    parameter int unsigned LATENCY = 2
) (
    input logic            i_clk,
    input logic [OP_W-1:0] i_x,
    input logic [OP_W-1:0] i_y
);

  logic [2*OP_W-1:0] product;
  logic [2*OP_W-1:0] plain;
  logic [LATENCY-1:0][2*OP_W-1:0] plain_copy;
  logic [7:0] steps = 8'd0;

  bnt_mul_leaf #(
      .OP_W(OP_W)
  ) u_dut (
      .i_clk    (i_clk),
      .i_x      (i_x),
      .i_y      (i_y),
      .o_product(product)
  );

  assign plain = (2 * OP_W)'(i_x) * (2 * OP_W)'(i_y);

  always_ff @(posedge i_clk) begin
    plain_copy[0] <= plain;
    for (int i = 1; i < LATENCY; i++) plain_copy[i] <= plain_copy[i-1];
    if (steps != 8'hff) steps <= steps + 8'd1;
  end

  always_comb begin
    if (steps >= 8'(LATENCY)) assert (product == plain_copy[LATENCY-1]);
  end

endmodule
