module bnt_mul_low
  import bnt_pkg::*;
#(
    parameter int unsigned FIELD_W = 256,
    parameter logic [MUL_MAX_W-1:0] MODULUS = MUL_MAX_W'(BLS_P)
) (
    input  logic               i_clk,
    input  logic [FIELD_W-1:0] i_product_lo,
    output logic [FIELD_W-1:0] o_m
);

  localparam logic [MUL_MAX_W-1:0] Q = mont_q(MODULUS, FIELD_W);
  localparam logic [MUL_MAX_W:0] Q_POS = csd_pos(Q);
  localparam logic [MUL_MAX_W:0] Q_NEG = csd_neg(Q);
  localparam int unsigned POS_ROWS = mul_digits_below(Q_POS, FIELD_W);
  localparam int unsigned NEG_ROWS = mul_digits_below(Q_NEG, FIELD_W);
  localparam int unsigned ROWS = POS_ROWS + NEG_ROWS + 1;
  localparam logic [MUL_MAX_W-1:0] ROW_CONST = mul_low_const(Q, FIELD_W);

  logic [ROWS-1:0][FIELD_W-1:0] rows;
  logic [FIELD_W-1:0] sum;
  logic [FIELD_W-1:0] carry;
  logic unused_carry;

  // csd rows of q, truncated to the field width
  for (genvar position = 0; position < FIELD_W; position++) begin : g_digit
    if (Q_POS[position]) begin : g_plus
      assign rows[mul_digits_below(Q_POS, position)] = i_product_lo << position;
    end
    if (Q_NEG[position]) begin : g_minus
      assign rows[POS_ROWS+mul_digits_below(Q_NEG, position)] = ~i_product_lo << position;
    end
  end

  assign rows[ROWS-1] = ROW_CONST[FIELD_W-1:0];

  bnt_mul_tree #(
      .ROWS (ROWS),
      .WIDTH(FIELD_W)
  ) u_tree (
      .i_clk  (i_clk),
      .i_rows (rows),
      .o_sum  (sum),
      .o_carry(carry)
  );

  bnt_mul_adder #(
      .WIDTH(FIELD_W)
  ) u_adder (
      .i_clk  (i_clk),
      .i_a    (sum),
      .i_b    (carry),
      .i_carry(1'b0),
      .o_sum  (o_m),
      .o_carry(unused_carry)
  );

endmodule
