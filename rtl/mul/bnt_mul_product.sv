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
  localparam int unsigned LEAF_W = mul_leaf_w(FIELD_W);
  localparam int unsigned LEAF_PRODUCT_W = 2 * LEAF_W;
  localparam int unsigned ROWS = MUL_PRODUCT_ROWS + 1;
  localparam logic [MUL_DOUBLE_W-1:0] ROW_CONST = mul_product_const(FIELD_W);

  logic [MUL_LEAVES-1:0][LEAF_W-1:0] leaf_x;
  logic [MUL_LEAVES-1:0][LEAF_W-1:0] leaf_y;
  logic [MUL_LEAVES-1:0][LEAF_PRODUCT_W-1:0] leaf_product;
  logic [ROWS-1:0][PRODUCT_W-1:0] rows;
  logic [PRODUCT_W-1:0] sum;
  logic [PRODUCT_W-1:0] carry;
  logic [FIELD_W-1:0] sum_hi;
  logic [FIELD_W-1:0] carry_hi;
  logic lo_carry;
  logic unused_carry;

  // karatsuba leaf operands
  bnt_mul_split #(
      .FIELD_W(FIELD_W)
  ) u_split (
      .i_clk(i_clk),
      .i_a  (i_a),
      .i_b  (i_b),
      .o_x  (leaf_x),
      .o_y  (leaf_y)
  );

  for (genvar leaf = 0; leaf < MUL_LEAVES; leaf++) begin : g_leaf
    bnt_mul_leaf #(
        .OP_W(LEAF_W)
    ) u_leaf (
        .i_clk    (i_clk),
        .i_x      (leaf_x[leaf]),
        .i_y      (leaf_y[leaf]),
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
