module bnt_mul_reduce_formal
  import bnt_pkg::*;
(
    input logic        i_clk,
    input logic [31:0] i_product
);

  localparam int unsigned FIELD_W = 16;
  localparam int unsigned DOUBLE_W = 2 * FIELD_W;
  localparam int unsigned WIDE_W = DOUBLE_W + 1;
  localparam logic [FIELD_W-1:0] P = 16'h3001;
  localparam logic [FIELD_W-1:0] Q = 16'h2fff;
  localparam int unsigned LOW_LATENCY = mul_low_latency(FIELD_W, MUL_MAX_W'(P));
  localparam int unsigned REDUCE_LATENCY = mul_reduce_latency(FIELD_W, MUL_MAX_W'(P));
  localparam int unsigned ROUND = mul_round_k(MUL_MAX_W'(P));
  localparam int unsigned LATENCY = LOW_LATENCY + REDUCE_LATENCY;

  logic [FIELD_W-1:0] m;
  logic [FIELD_W+ROUND-1:0] product_aligned;
  logic [FIELD_W-1:0] c;
  logic [7:0] steps = 8'd0;
  logic [LATENCY-1:0][DOUBLE_W-1:0] product_copy;
  logic [DOUBLE_W-1:0] product_issued;
  logic [FIELD_W-1:0] mb;
  logic [WIDE_W-1:0] reduced;
  logic [WIDE_W-1:0] target;

  // the same low product, alignment and reduction as the multiplier
  bnt_mul_low #(
      .FIELD_W(FIELD_W),
      .MODULUS(MUL_MAX_W'(P))
  ) u_low (
      .i_clk       (i_clk),
      .i_product_lo(i_product[FIELD_W-1:0]),
      .o_m         (m)
  );

  bnt_mul_delay #(
      .WIDTH(FIELD_W + ROUND),
      .DEPTH(LOW_LATENCY)
  ) u_delay (
      .i_clk (i_clk),
      .i_data(i_product[DOUBLE_W-1:FIELD_W-ROUND]),
      .o_data(product_aligned)
  );

  bnt_mul_reduce #(
      .FIELD_W(FIELD_W),
      .MODULUS(MUL_MAX_W'(P))
  ) u_reduce (
      .i_clk        (i_clk),
      .i_product_top(product_aligned),
      .i_m          (m),
      .o_c          (c)
  );

  always @(posedge i_clk) begin
    product_copy <= {product_copy[LATENCY-2:0], i_product};
    if (steps != 8'hff) steps <= steps + 8'd1;
  end

  assign product_issued = product_copy[LATENCY-1];

  // c * 2^16 - ma must be an explicit multiple of p, with mb the montgomery quotient
  assign mb = FIELD_W'(product_issued[FIELD_W-1:0] * Q);
  assign reduced = (WIDE_W'(c) << FIELD_W);
  assign target = WIDE_W'(product_issued) + WIDE_W'(mb) * WIDE_W'(P);

  // any product of two canonical operands
  always_comb assume (i_product < DOUBLE_W'(P) * DOUBLE_W'(P));

  always_comb begin
    if (steps >= 8'(LATENCY)) begin
      assert (c < P);
      assert (reduced == target || reduced + (WIDE_W'(P) << FIELD_W) == target);
    end
  end

endmodule
