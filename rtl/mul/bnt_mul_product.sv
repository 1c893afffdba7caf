module bnt_mul_product
  import bnt_pkg::*;
#(
    parameter int unsigned FIELD_W = 256
) (
    input  logic               i_clk,
    input  logic [FIELD_W-1:0] i_a,
    input  logic [FIELD_W-1:0] i_b,
    output logic [FIELD_W-1:0] o_product_lo,
    output logic [FIELD_W-1:0] o_product_hi
);

  localparam int unsigned PRODUCT_W = 2 * FIELD_W;
  localparam int unsigned HALF_0 = FIELD_W / 2;
  localparam int unsigned HALF_1 = FIELD_W / 4;
  localparam int unsigned HALF_2 = FIELD_W / 8;
  localparam int unsigned SPLIT_0_W = FIELD_W - HALF_0 + 1;
  localparam int unsigned SPLIT_1_W = SPLIT_0_W - HALF_1 + 1;
  localparam int unsigned LEAF_W = mul_leaf_w(FIELD_W);
  localparam int unsigned LEAF_PRODUCT_W = 2 * LEAF_W;
  localparam int unsigned ROWS = MUL_PRODUCT_ROWS + 1;
  localparam logic [MUL_DOUBLE_W-1:0] ROW_CONST = mul_product_const(FIELD_W);

  logic [2:0][SPLIT_0_W-1:0] x_0;
  logic [2:0][SPLIT_0_W-1:0] y_0;
  logic [8:0][SPLIT_1_W-1:0] x_1;
  logic [8:0][SPLIT_1_W-1:0] y_1;
  logic [MUL_LEAVES-1:0][LEAF_W-1:0] x_2;
  logic [MUL_LEAVES-1:0][LEAF_W-1:0] y_2;
  logic [MUL_LEAVES-1:0][LEAF_PRODUCT_W-1:0] leaf_product;
  logic [ROWS-1:0][PRODUCT_W-1:0] rows;
  logic [PRODUCT_W-1:0] sum;
  logic [PRODUCT_W-1:0] carry;
  logic [FIELD_W-1:0] sum_hi;
  logic [FIELD_W-1:0] carry_hi;
  logic lo_carry;
  logic unused_carry;

  // karatsuba operand splits
  bnt_mul_split #(
      .PAIRS(1),
      .IN_W (FIELD_W),
      .HALF (HALF_0)
  ) u_split_0 (
      .i_clk(i_clk),
      .i_x  (i_a),
      .i_y  (i_b),
      .o_x  (x_0),
      .o_y  (y_0)
  );

  bnt_mul_split #(
      .PAIRS(3),
      .IN_W (SPLIT_0_W),
      .HALF (HALF_1)
  ) u_split_1 (
      .i_clk(i_clk),
      .i_x  (x_0),
      .i_y  (y_0),
      .o_x  (x_1),
      .o_y  (y_1)
  );

  bnt_mul_split #(
      .PAIRS(9),
      .IN_W (SPLIT_1_W),
      .HALF (HALF_2)
  ) u_split_2 (
      .i_clk(i_clk),
      .i_x  (x_1),
      .i_y  (y_1),
      .o_x  (x_2),
      .o_y  (y_2)
  );

  for (genvar leaf = 0; leaf < MUL_LEAVES; leaf++) begin : g_leaf
    bnt_mul_leaf #(
        .OP_W(LEAF_W)
    ) u_leaf (
        .i_clk    (i_clk),
        .i_x      (x_2[leaf]),
        .i_y      (y_2[leaf]),
        .o_product(leaf_product[leaf])
    );
  end

  // a leaf enters the sum once per term of its karatsuba weight. subtracted terms are
  // complemented here, and ROW_CONST carries their +1 and sign extension.
  for (genvar leaf = 0; leaf < MUL_LEAVES; leaf++) begin : g_row_leaf
    for (genvar term = 0; term < MUL_TERMS; term++) begin : g_row_term
      if (mul_term_valid(leaf, term)) begin : g_row
        localparam int unsigned ROW = mul_term_row(leaf, term);
        localparam int unsigned OFFSET = mul_term_offset(FIELD_W, leaf, term);

        if (mul_term_negative(leaf, term)) begin : g_minus
          logic [LEAF_PRODUCT_W-1:0] inverse;
          assign inverse   = ~leaf_product[leaf];
          assign rows[ROW] = PRODUCT_W'(inverse) << OFFSET;
        end else begin : g_plus
          assign rows[ROW] = PRODUCT_W'(leaf_product[leaf]) << OFFSET;
        end
      end
    end
  end

  assign rows[ROWS-1] = ROW_CONST[PRODUCT_W-1:0];

  bnt_mul_tree #(
      .ROWS (ROWS),
      .WIDTH(PRODUCT_W)
  ) u_tree (
      .i_clk  (i_clk),
      .i_rows (rows),
      .o_sum  (sum),
      .o_carry(carry)
  );

  // low half, then high half
  bnt_mul_adder #(
      .WIDTH(FIELD_W)
  ) u_adder_lo (
      .i_clk  (i_clk),
      .i_a    (sum[FIELD_W-1:0]),
      .i_b    (carry[FIELD_W-1:0]),
      .i_carry(1'b0),
      .o_sum  (o_product_lo),
      .o_carry(lo_carry)
  );

  bnt_mul_delay #(
      .WIDTH(2 * FIELD_W),
      .DEPTH(mul_add_stages(FIELD_W))
  ) u_hi_delay (
      .i_clk (i_clk),
      .i_data({sum[PRODUCT_W-1:FIELD_W], carry[PRODUCT_W-1:FIELD_W]}),
      .o_data({sum_hi, carry_hi})
  );

  bnt_mul_adder #(
      .WIDTH(FIELD_W)
  ) u_adder_hi (
      .i_clk  (i_clk),
      .i_a    (sum_hi),
      .i_b    (carry_hi),
      .i_carry(lo_carry),
      .o_sum  (o_product_hi),
      .o_carry(unused_carry)
  );

endmodule
