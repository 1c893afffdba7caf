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

  // one reset cycle at the start
  always @(posedge i_clk) started <= 1'b1;
  assign rst_n = started;

  always_comb begin
    assume (i_a < P);
    assume (i_b < P);
  end

  bnt_mont_mul #(
      .FIELD_W(FIELD_W),
      .MODULUS(256'(P)),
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

  assign a_issued = a_copy[MUL_LATENCY-1];
  assign b_issued = b_copy[MUL_LATENCY-1];

  // c * 2^16 - a * b must be an explicit multiple of p, with mb the montgomery quotient
  assign product = DOUBLE_W'(a_issued) * DOUBLE_W'(b_issued);
  assign mb = FIELD_W'(product[FIELD_W-1:0] * Q);
  assign reduced = (WIDE_W'(c_out) << FIELD_W);
  assign target = WIDE_W'(product) + WIDE_W'(mb) * WIDE_W'(P);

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
