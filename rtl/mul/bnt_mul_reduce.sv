module bnt_mul_reduce
  import bnt_pkg::*;
#(
    parameter int unsigned FIELD_W = 256,
    parameter logic [MUL_MAX_W-1:0] MODULUS = MUL_MAX_W'(BLS_P)
) (
    input  logic                                    i_clk,
    input  logic [FIELD_W+mul_round_k(MODULUS)-1:0] i_product_top,
    input  logic [                     FIELD_W-1:0] i_m,
    output logic [                     FIELD_W-1:0] o_c
);

  localparam int unsigned ROUND = mul_round_k(MODULUS);
  localparam int unsigned DROP = FIELD_W - ROUND;
  localparam int unsigned TREE_W = FIELD_W + ROUND;
  localparam logic [MUL_MAX_W:0] P_POS = csd_pos(MODULUS);
  localparam logic [MUL_MAX_W:0] P_NEG = csd_neg(MODULUS);
  localparam int unsigned POS_ROWS = csd_count(P_POS);
  localparam int unsigned NEG_ROWS = csd_count(P_NEG);
  localparam int unsigned ROWS = POS_ROWS + NEG_ROWS + 2;
  localparam logic [MUL_DOUBLE_W-1:0] ROW_CONST = mul_reduce_const(MODULUS, FIELD_W);
  localparam logic [MUL_DOUBLE_W-1:0] MINUS_P = mul_minus_p(MODULUS, FIELD_W);

  logic [FIELD_W-1:0] m_inverse;
  logic [ROWS-1:0][TREE_W-1:0] rows;
  logic [TREE_W-1:0] sum;
  logic [TREE_W-1:0] carry;
  logic [TREE_W:0] trial_a;
  logic [TREE_W:0] trial_b;
  logic [TREE_W:0] trial_c;
  logic [TREE_W:0] trial_sum;
  logic [TREE_W:0] trial_carry;
  logic [TREE_W:0] total;
  logic [TREE_W:0] trial;
  logic unused_total_carry;
  logic unused_trial_carry;
  logic below_p;
  logic [FIELD_W-1:0] c_nxt;
  logic [FIELD_W-1:0] c_r;

  assign m_inverse = ~i_m;

  // only the top ROUND columns below the field width enter the tree. the dropped columns
  // of the whole sum are a multiple of 2^DROP below 2^FIELD_W, and the 2^ROUND - 1 added
  // in ROW_CONST makes the carry out of the kept columns exact.
  assign rows[0]   = i_product_top;

  for (genvar position = 0; position < FIELD_W; position++) begin : g_digit
    if (P_POS[position]) begin : g_plus
      localparam int unsigned ROW = 1 + mul_digits_below(P_POS, position);
      assign rows[ROW] = TREE_W'(((2 * FIELD_W)'(i_m) << position) >> DROP);
    end
    if (P_NEG[position]) begin : g_minus
      localparam int unsigned ROW = 1 + POS_ROWS + mul_digits_below(P_NEG, position);
      assign rows[ROW] = TREE_W'(((2 * FIELD_W)'(m_inverse) << position) >> DROP);
    end
  end

  assign rows[ROWS-1] = ROW_CONST[TREE_W-1:0];

  bnt_mul_tree #(
      .ROWS (ROWS),
      .WIDTH(TREE_W)
  ) u_tree (
      .i_clk  (i_clk),
      .i_rows (rows),
      .o_sum  (sum),
      .o_carry(carry)
  );

  // trial subtract of p alongside the plain sum
  assign trial_a = {1'b0, sum};
  assign trial_b = {1'b0, carry};
  assign trial_c = MINUS_P[TREE_W:0];
  assign trial_sum = trial_a ^ trial_b ^ trial_c;
  assign trial_carry = {
    ((trial_a[TREE_W-1:0] & trial_b[TREE_W-1:0]) | (trial_a[TREE_W-1:0] & trial_c[TREE_W-1:0]) |
     (trial_b[TREE_W-1:0] & trial_c[TREE_W-1:0])),
    1'b0
  };

  bnt_mul_adder #(
      .WIDTH(TREE_W + 1)
  ) u_adder_total (
      .i_clk  (i_clk),
      .i_a    (trial_a),
      .i_b    (trial_b),
      .i_carry(1'b0),
      .o_sum  (total),
      .o_carry(unused_total_carry)
  );

  bnt_mul_adder #(
      .WIDTH(TREE_W + 1)
  ) u_adder_trial (
      .i_clk  (i_clk),
      .i_a    (trial_sum),
      .i_b    (trial_carry),
      .i_carry(1'b0),
      .o_sum  (trial),
      .o_carry(unused_trial_carry)
  );

  // the tree works modulo 2^TREE_W and the plain sum can carry into its top bit. that
  // carry also flips the sign bit of the trial, and the xor cancels it.
  assign below_p = trial[TREE_W] ^ total[TREE_W];
  assign c_nxt   = below_p ? total[TREE_W-1:ROUND] : trial[TREE_W-1:ROUND];

  always_ff @(posedge i_clk) begin
    c_r <= c_nxt;
  end

  assign o_c = c_r;

endmodule
