module bnt_mul_parts_formal_tb #(
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned FIELD_W = 16;
  localparam logic [FIELD_W-1:0] P = 16'h3001;

  logic clk = 1'b0;
  logic [415:0] a;
  logic [415:0] b;
  logic carry;
  logic [125:0][31:0] rows;
  logic [FIELD_W-1:0] x;
  logic [FIELD_W-1:0] y;
  logic [2*FIELD_W-1:0] product;
  int unsigned cycles;

  always #5 clk = !clk;

  bnt_prefix_adder_formal u_prefix (
      .i_clk  (clk),
      .i_a    (a[63:0]),
      .i_b    (b[63:0]),
      .i_carry(carry)
  );

  bnt_mul_adder_formal #(
      .FIRST(0),
      .LAST (16)
  ) u_adder (
      .i_clk  (clk),
      .i_a    (a[392:0]),
      .i_b    (b[392:0]),
      .i_carry(carry)
  );

  bnt_mul_leaf_formal u_leaf (
      .i_clk(clk),
      .i_x  (a[4:0]),
      .i_y  (b[4:0])
  );

  bnt_mul_tree_formal u_tree (
      .i_clk (clk),
      .i_rows(rows)
  );

  bnt_mul_product_formal u_product (
      .i_clk(clk),
      .i_a  (x),
      .i_b  (y)
  );

  bnt_mul_low_formal u_low (
      .i_clk       (clk),
      .i_product_lo(product[FIELD_W-1:0])
  );

  bnt_mul_reduce_formal u_reduce (
      .i_clk    (clk),
      .i_product(product)
  );

  // wide words with runs of ones and zeros, so that long carries occur
  function automatic logic [415:0] pick_word();
    logic [415:0] word;
    for (int i = 0; i < 13; i++) word[32*i+:32] = $urandom;
    case ($urandom_range(
        3, 0
    ))
      0: word = '1;
      1: word = word | (word << 1) | (word << 2) | (word << 3);
      2: word = word & (word << 1) & (word << 2);
      default: ;
    endcase
    return word;
  endfunction

  // operands below the modulus, with the edge values 0, 1 and p - 1 often
  function automatic logic [FIELD_W-1:0] pick_operand();
    case ($urandom_range(
        7, 0
    ))
      0: return '0;
      1: return FIELD_W'(1);
      2: return P - 1'b1;
      default: return FIELD_W'($urandom_range(P - 1, 0));
    endcase
  endfunction

  initial begin
    a = '0;
    b = '0;
    carry = 1'b0;
    rows = '0;
    x = '0;
    y = '0;
    product = '0;
    cycles = 0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      a = pick_word();
      b = pick_word();
      carry = 1'($urandom);
      for (int row = 0; row < 126; row++) rows[row] = $urandom;
      x = pick_operand();
      y = pick_operand();
      product = (2 * FIELD_W)'(pick_operand()) * (2 * FIELD_W)'(pick_operand());
      cycles++;
    end
    @(negedge clk);
    $display("mul_parts: %0d cycles checked", cycles);
    $finish;
  end

endmodule
