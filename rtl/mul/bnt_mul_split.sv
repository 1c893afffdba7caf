module bnt_mul_split
  import bnt_pkg::*;
#(
    parameter int unsigned FIELD_W = 256,
    parameter int unsigned LEAF_W  = mul_leaf_w(FIELD_W)
) (
    input  logic                              i_clk,
    input  logic [   FIELD_W-1:0]             i_a,
    input  logic [   FIELD_W-1:0]             i_b,
    output logic [MUL_LEAVES-1:0][LEAF_W-1:0] o_x,
    output logic [MUL_LEAVES-1:0][LEAF_W-1:0] o_y
);

  localparam int unsigned DIGIT_W = FIELD_W / MUL_DIGITS;
  localparam int unsigned ADD_STAGES = mul_add_stages(LEAF_W, MUL_LEAF_ADD_W);

  logic [MUL_DIGITS-1:0][DIGIT_W-1:0] a_digits;
  logic [MUL_DIGITS-1:0][DIGIT_W-1:0] b_digits;

  assign a_digits = i_a;
  assign b_digits = i_b;

  // half sums are kept as sums of digits, so a leaf operand is one add of the digits that its
  // three levels select. the other rows are zero to give every leaf the same latency.
  for (genvar leaf = 0; leaf < MUL_LEAVES; leaf++) begin : g_leaf
    logic [MUL_DIGITS-1:0][LEAF_W-1:0] x_rows;
    logic [MUL_DIGITS-1:0][LEAF_W-1:0] y_rows;
    logic [LEAF_W-1:0] x_sum;
    logic [LEAF_W-1:0] x_carry;
    logic [LEAF_W-1:0] y_sum;
    logic [LEAF_W-1:0] y_carry;
    logic unused_x_carry;
    logic unused_y_carry;

    for (genvar digit = 0; digit < MUL_DIGITS; digit++) begin : g_digit
      if (mul_leaf_selects(leaf, digit)) begin : g_take
        assign x_rows[digit] = LEAF_W'(a_digits[digit]);
        assign y_rows[digit] = LEAF_W'(b_digits[digit]);
      end else begin : g_skip
        assign x_rows[digit] = '0;
        assign y_rows[digit] = '0;
      end
    end

    bnt_mul_tree #(
        .ROWS (MUL_DIGITS),
        .WIDTH(LEAF_W)
    ) u_x_tree (
        .i_clk  (i_clk),
        .i_rows (x_rows),
        .o_sum  (x_sum),
        .o_carry(x_carry)
    );

    bnt_mul_tree #(
        .ROWS (MUL_DIGITS),
        .WIDTH(LEAF_W)
    ) u_y_tree (
        .i_clk  (i_clk),
        .i_rows (y_rows),
        .o_sum  (y_sum),
        .o_carry(y_carry)
    );

    bnt_mul_adder #(
        .WIDTH (LEAF_W),
        .STAGES(ADD_STAGES)
    ) u_x_adder (
        .i_clk  (i_clk),
        .i_a    (x_sum),
        .i_b    (x_carry),
        .i_carry(1'b0),
        .o_sum  (o_x[leaf]),
        .o_carry(unused_x_carry)
    );

    bnt_mul_adder #(
        .WIDTH (LEAF_W),
        .STAGES(ADD_STAGES)
    ) u_y_adder (
        .i_clk  (i_clk),
        .i_a    (y_sum),
        .i_b    (y_carry),
        .i_carry(1'b0),
        .o_sum  (o_y[leaf]),
        .o_carry(unused_y_carry)
    );
  end

endmodule
