module bnt_mul_leaf
  import bnt_pkg::*;
#(
    parameter int unsigned OP_W = 35
) (
    input  logic              i_clk,
    input  logic [  OP_W-1:0] i_x,
    input  logic [  OP_W-1:0] i_y,
    output logic [2*OP_W-1:0] o_product
);

  logic [OP_W-1:0][2*OP_W-1:0] partial;
  logic [2*OP_W-1:0] sum;
  logic [2*OP_W-1:0] carry;
  logic unused_carry;

  for (genvar row = 0; row < OP_W; row++) begin : g_partial
    assign partial[row] = (2 * OP_W)'(i_x & {OP_W{i_y[row]}}) << row;
  end

  bnt_mul_tree #(
      .ROWS (OP_W),
      .WIDTH(2 * OP_W)
  ) u_tree (
      .i_clk  (i_clk),
      .i_rows (partial),
      .o_sum  (sum),
      .o_carry(carry)
  );

  // final add, carry out always clear
  bnt_mul_adder #(
      .WIDTH (2 * OP_W),
      .STAGES(mul_add_stages(2 * OP_W, MUL_LEAF_ADD_W))
  ) u_adder (
      .i_clk  (i_clk),
      .i_a    (sum),
      .i_b    (carry),
      .i_carry(1'b0),
      .o_sum  (o_product),
      .o_carry(unused_carry)
  );

endmodule
