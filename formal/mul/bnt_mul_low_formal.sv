module bnt_mul_low_formal
  import bnt_pkg::*;
(
    input logic        i_clk,
    input logic [15:0] i_product_lo
);

  localparam int unsigned FIELD_W = 16;
  localparam logic [FIELD_W-1:0] P = 16'h3001;
  localparam logic [FIELD_W-1:0] Q = 16'h2fff;
  localparam int unsigned LATENCY = 2;

  if (FIELD_W'(P * Q) != '1) begin : g_q_check
    $error("Q is not -1 / P modulo 2^16");
  end

  logic [FIELD_W-1:0] m;
  logic [FIELD_W-1:0] plain;
  logic [LATENCY-1:0][FIELD_W-1:0] plain_copy;
  logic [7:0] steps = 8'd0;

  bnt_mul_low #(
      .FIELD_W(FIELD_W),
      .MODULUS(MUL_MAX_W'(P))
  ) u_dut (
      .i_clk       (i_clk),
      .i_product_lo(i_product_lo),
      .o_m         (m)
  );

  assign plain = i_product_lo * Q;

  always_ff @(posedge i_clk) begin
    plain_copy[0] <= plain;
    for (int i = 1; i < LATENCY; i++) plain_copy[i] <= plain_copy[i-1];
    if (steps != 8'hff) steps <= steps + 8'd1;
  end

  always_comb begin
    if (steps >= 8'(LATENCY)) assert (m == plain_copy[LATENCY-1]);
  end

endmodule
