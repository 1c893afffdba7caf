module bnt_mont_mul_formal
  import bnt_pkg::*;
(
    input logic        i_clk,
    input logic        i_valid,
    input logic [15:0] i_a,
    input logic [15:0] i_b
);

  localparam int unsigned FIELD_W = 16;
  localparam logic [FIELD_W-1:0] P = 16'h3001;
  localparam int unsigned DOUBLE_W = 2 * FIELD_W;
  localparam int unsigned WIDE_W = DOUBLE_W + 1;
  localparam logic [FIELD_W-1:0] Q = 16'h2fff;
  localparam int unsigned PRODUCT_LATENCY = mul_product_latency(FIELD_W);

  logic rst_n;
  logic started = 1'b0;
  logic valid_out;
  logic [FIELD_W-1:0] c_out;
  logic unused_tag;
  logic [MUL_LATENCY-1:0] valid_copy;
  logic [MUL_LATENCY-1:0][FIELD_W-1:0] a_copy;
  logic [MUL_LATENCY-1:0][FIELD_W-1:0] b_copy;
  logic [FIELD_W-1:0] a_issued;
  logic [FIELD_W-1:0] b_issued;
  logic [DOUBLE_W-1:0] product;
  logic [FIELD_W-1:0] mb;
  logic [WIDE_W-1:0] reduced;
  logic [WIDE_W-1:0] target;
  logic [PRODUCT_LATENCY:0][FIELD_W-1:0] a_product_copy;
  logic [PRODUCT_LATENCY:0][FIELD_W-1:0] b_product_copy;
  logic [DOUBLE_W-1:0] product_lo_plain;
  logic [DOUBLE_W-1:0] product_hi_plain;
  logic [7:0] steps = 8'd0;

  // one reset cycle at the start
  always @(posedge i_clk) started <= 1'b1;
  assign rst_n = started;

  bnt_mont_mul #(
      .FIELD_W(FIELD_W),
      .MODULUS(MUL_MAX_W'(P)),
      .TAG_W  (1)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(i_valid),
      .i_a    (i_a),
      .i_b    (i_b),
      .i_tag  (1'b0),
      .o_valid(valid_out),
      .o_c    (c_out),
      .o_tag  (unused_tag)
  );

  // the harness's own copy of every operand pair
  always_ff @(posedge i_clk) begin
    valid_copy <= {valid_copy[MUL_LATENCY-2:0], i_valid && rst_n};
    a_copy <= {a_copy[MUL_LATENCY-2:0], i_a};
    b_copy <= {b_copy[MUL_LATENCY-2:0], i_b};
    if (!rst_n) valid_copy <= '0;
  end

  // the proof cuts the product's outputs and assumes what the product proofs show, a plain
  // product of its operand registers with the high half one cycle after the low half
  always_ff @(posedge i_clk) begin
    a_product_copy <= {a_product_copy[PRODUCT_LATENCY-1:0], u_dut.a_r};
    b_product_copy <= {b_product_copy[PRODUCT_LATENCY-1:0], u_dut.b_r};
    if (steps != 8'hff) steps <= steps + 8'd1;
  end

  assign product_lo_plain = DOUBLE_W'(a_product_copy[PRODUCT_LATENCY-1]) *
      DOUBLE_W'(b_product_copy[PRODUCT_LATENCY-1]);
  assign product_hi_plain = DOUBLE_W'(a_product_copy[PRODUCT_LATENCY]) *
      DOUBLE_W'(b_product_copy[PRODUCT_LATENCY]);

  assign a_issued = a_copy[MUL_LATENCY-1];
  assign b_issued = b_copy[MUL_LATENCY-1];

  // c * 2^16 - a * b must be an explicit multiple of p, with mb the montgomery quotient
  assign product = DOUBLE_W'(a_issued) * DOUBLE_W'(b_issued);
  assign mb = FIELD_W'(product[FIELD_W-1:0] * Q);
  assign reduced = (WIDE_W'(c_out) << FIELD_W);
  assign target = WIDE_W'(product) + WIDE_W'(mb) * WIDE_W'(P);

  always_comb begin
    assume (i_a < P);
    assume (i_b < P);
    if (steps >= 8'(PRODUCT_LATENCY)) assume (u_dut.product_lo == product_lo_plain[FIELD_W-1:0]);
    if (steps > 8'(PRODUCT_LATENCY))
      assume (u_dut.product_hi == product_hi_plain[DOUBLE_W-1:FIELD_W]);
  end

  always_comb begin
    if (rst_n) begin
      assert (valid_out == valid_copy[MUL_LATENCY-1]);
      if (valid_out) begin
        assert (c_out < P);
        assert (reduced == target || reduced + (WIDE_W'(P) << FIELD_W) == target);
      end
    end
  end

endmodule
